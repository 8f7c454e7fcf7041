Exuma-RTU test plan
===================

The top-level testbench drives every port of ``xrt_top`` from a shader model,
an AXI4 slave memory and an APB4 driver, and checks each response against the
C reference model over DPI. Every final response and candidate must match the
model bit for bit, every error log entry must match an event that the model
predicts, and the error and performance counters are compared with the
model's counts at the end of each case. Assertions on the port protocols run
in every case. A case is a file of parameters for the scene generator, the
rays and the testbench, and its seed fixes every random choice.

We measure coverage with cover points in the testbench. A cover point is
either a bin of a covergroup or a ``cover property``, and it is hit when its
count in the simulator's coverage data is above zero. ``make test`` merges the
data of every top-level case and fails when a testbench cover point has a
count of zero, unless the known-issues list names it.

Cases
-----

=========================  =========================================================
Case                       Content
=========================  =========================================================
blas_opaque                opaque BLAS, every result also checked by brute force
blas_random                random BLAS with non-opaque and procedural candidates
zero_dir_planes            origins on slab planes, direction components of +0 and -0
ancestor_loop              child references back to the root, visit limit 150
bad_rays                   every kind of malformed ray, ray masks of zero
window_fault               references past the window limit
axi_read_error             read errors on shallow node lines with many waiters
axi_error_any              read errors on random node, leaf and record lines
watertight                 rays through shared edges and vertices of a closed mesh
resume_evicted             candidates resumed after 1,500 to 3,000 cycles
tlas_opaque                instances with every transform kind and bad matrices
tlas_random                instances with masks, flags and stale resume commands
nested_instance            instance references below an instance
reset_traffic              two resets in mid-traffic under backpressure
malformed_mix              10% malformed rays among good ones
deep_stack                 stacks past the on-chip ring, with a read error
latency                    a few rays at a time, latency of BLAS entry and exit
spill_write_error          spill write errors beside node read errors of other rays
spill_write_late           spill write errors with late write responses, some after the final response
stack_fill_error           error responses on stack fill reads
chain_write_end            every spill write fails while its ray still needs the block
chain_write_log            every spill write fails after its ray ended at a candidate
chain_fill_end             every fill fails while its ray still needs the block
chain_fill_log             every fill fails after its ray ended at a candidate
chain_fill_drop            every fill fails after its refill was dropped
loop_push1_limit1000       loop back to an ancestor pushing one entry a trip, visit
                           limit 1,000
loop_push1_limit4096       the same at the default visit limit of 4,096
loop_push3_limit1000       loop back to an ancestor pushing three entries a trip,
                           visit limit 1,000
loop_push3_limit4096       the same at the default visit limit of 4,096
deep_overflow              chain of 100 nodes without a loop, stacks past 256 entries
deep_overflow_blas         deep chain into an instance, BLAS stack base at 256
window_spill_deep          deep chain, window limit inside slot 128's spill area
window_spill_blas          chain into an instance, the first BLAS push spills the older
                           TLAS half out of the window
window_spill_all           the whole spill area outside the window
window_spill_limit         spill outside the window in the step that reaches the visit
                           limit
window_spill_read          spill outside the window followed by a read error on the
                           ray's next line
window_spill_tlas          instances with deep stacks, window limit between slots 95 and
                           96, with fill errors and node read errors
window_spill_open          window limit inside slot 0's spill area, late write responses
bench                      4,096 random rays against 1,024 instances
bench_malformed            the benchmark with 10% malformed rays
wide_blas_opaque           opaque BLAS of wide nodes, every result also checked by brute force
wide_blas_random           BLAS of wide nodes with non-opaque and procedural candidates
wide_planes                wide nodes over integer bounds, origins on their planes,
                           direction components of +0 and -0
wide_tlas_fp32_blas        wide TLAS over FP32 BLASes, every transform kind and bad matrices
wide_blas_fp32_tlas        FP32 TLAS over wide BLASes, masks, flags and ray masks of zero
wide_mixed_blas            one BLAS of FP32 and wide nodes mixed node by node
wide_mixed_tlas            mixed TLAS over wide, FP32 and mixed BLASes
wide_bad_nodes             wide nodes with NaN and infinite origins, exponents of -128 and
                           127, valid masks of 0x00 and 0xFF, inverted children
wide_bad_tlas              the same in a wide TLAS and its BLASes, with nested instances
wide_inverted              inverted wide children that the outward rounding makes enterable
wide_window_fault          references past the window limit in wide nodes
wide_ancestor_loop         wide children back to the root, visit limit 150
wide_loop_push7_limit1000  loop of one wide node pushing seven entries a trip, visit limit
                           1,000
wide_loop_push7_limit4096  the same at the default visit limit of 4,096
wide_deep_stack            dense BLAS of wide nodes, stacks past the on-chip ring, with a
                           read error
wide_deep_tlas             instances over wide nodes with deep TLAS and BLAS stacks, with
                           fill errors
wide_deep_overflow         chain of 60 wide nodes pushing seven entries a node, stacks past
                           256 entries
wide_deep_overflow_blas    chain of 36 wide nodes into an instance, BLAS stack base at 256
wide_resume_evicted        candidates in wide BLASes resumed after 1,500 to 3,000 cycles
wide_reset_traffic         two resets in mid-traffic on a wide TLAS under backpressure
bench_wide                 the benchmark's instances, BLASes and rays built of wide nodes
motion_random              static and motion instances of every shape, masks, flags and
                           candidates, rays at random times
motion_turn                every instance turns 90 degrees about z over the frame, rays
                           at random times
motion_mirror              every instance mirrors one axis over the frame, rays at times
                           around the singular one
motion_mirror_half         the mirror pair with every ray at time 0.5
motion_bad_m1              motion records with a NaN or infinite element in M1 alone
motion_wide_tlas           wide TLAS of static and motion instances over wide, FP32 and
                           mixed BLASes
motion_fp32_tlas           FP32 TLAS of static and motion instances over wide and FP32
                           BLASes, masks and flags
motion_line_share          motion record lines also read as record halves and triangle
                           lines, references of the other kind
motion_resume_evicted      candidates in motion instances resumed after 1,500 to 3,000
                           cycles
motion_axi_error           read errors on random lines of a TLAS of motion instances
motion_reset_traffic       two resets in mid-traffic over static and motion instances
bad_time_mix               10% malformed rays, bad times among them, over static and
                           motion instances
motion_latency             a few rays at a time over static and motion records, latency
                           of BLAS entry by record kind and of BLAS exit
bench_motion               the benchmark with every instance in motion, random times
orient_mixed               oriented and axis-aligned wide nodes with FP32 nodes, in the
                           TLAS and in wide, FP32 and mixed BLASes
orient_rotations           random, stretched, singular, zero, identity, permutation and
                           extreme rotations, rotations with the flag clear
orient_thin                bundles of thin strips at random angles, every wide node
                           oriented, some strips non-opaque
orient_motion              oriented wide TLAS over static and motion instances bounded
                           in the rotated frame over their motion
orient_bad_nodes           corrupted oriented nodes in a wide TLAS and its BLASes
orient_reset_traffic       oriented TLAS and BLASes under backpressure, two resets in
                           mid-traffic
orient_resume_evicted      candidates in oriented BLASes resumed after other rays
                           evicted their lines
orient_planes              origins on the planes of oriented children, directions in
                           those planes with +0 and -0 world components
bench_thin                 thin-strip benchmark with oriented BLAS nodes
bench_thin_aabb            the same triangles, topology and rays, every node
                           axis-aligned
bin_off_random             binning off over instances with masks, flags and
                           candidates of both kinds
bin_octant_random          binning by cell and octant with every key drawn, BIN_SKIP 2
bin_backpressure           resp_ready low for long stretches, every slot and the bin
                           buffer full, then the drain
bin_reset_traffic          two resets while the bin buffer holds at least 64 rays
bin_writes                 MODE, CELL_EXP and BIN_SKIP written under traffic
bin_one_cell               every origin in one cell, so one bin holds every ray
bin_every_cell             origins over 4 x 4 x 4 cells, so every bin holds rays
bin_malformed              10% malformed rays with binning by cell and stretches of
                           resp_ready low
bin_order_cell             release order by cell, BIN_SKIP 0, CELL_EXP -128, -1, 0,
                           4 and 127, edge, zero, subnormal and huge origins
bin_order_octant           release order by cell and octant with signed zero
                           directions, then MODE OFF and MODE 3
bin_order_skip             bins of very different sizes at BIN_SKIP 15, 2, 1 and 8
bin_order_writes           BIN_CTRL between the rays of a round, BIN_SKIP in mid-turn,
                           STATUS reads next to acceptances
bin_order_reset            reset with rays in the buffer, then rounds from the reset
                           state
window_after_accept        window, spill base and INVALIDATE written in the cycle after
                           an acceptance and after the unit has been idle
reread_limit2              both candidates of a triangle line ignored, visit limit 2,
                           ends with VISIT_LIMIT before the opaque leaf behind them
reread_limit3              the same at visit limit 3, which reaches the opaque leaf
                           and ends with HIT
reread_limit4              the same at visit limit 4
reread_limit_tlas          a low visit limit over mostly non-opaque triangles walked in
                           TLAS mode, candidates resumed 1,500 to 3,000 cycles late, so
                           many rays read a line again near their limit
reread_limit_blas          the same in FP32 and wide BLASes under static and motion
                           instances
reread_limit_wide          the same under a wide TLAS with every candidate ignored
bench_off                  the benchmark with binning off
bench_bounce               bounce rays in warps from patches of the benchmark's scene
bench_bounce_off           the bounce rays with binning off
=========================  =========================================================

The reference model has no timing. Where the specification lets timing
decide the outcome, the testbench accepts each outcome that the
specification allows and nothing else:

- A stack error response (a spill write or a fill read) that reaches the
  unit after the ray's final response was accepted must only be logged, with
  the block address as info.
- One that arrives earlier may end the ray with its stack code (info 0), or
  be logged while the ray gives its own result, because the ray may have
  ended already inside the unit. A failed spill write leaves references in
  memory that end any walk that reads them, and a failed fill beat carries
  the same pattern, so a ray that goes on with that data does not match the
  model.
- Rays that a stack error ends early count only toward an upper bound of the
  visit counters.
- When the stack code equals the model's own ending (AXI_READ from a fill
  beside a node read error later in the walk), the two cannot be told
  apart, so the final response may come before all of the model's
  candidates.

Which of these outcomes a stack error has depends on when the unit issues
its spills and refills, so the chain cases fix the outcome by the
structure of the walk. Their scene is a chain of six nodes. Each node enters
all four children and pushes three, so every ray reaches a depth of 18 and
spills block 0. The pushed references are empty nodes, and one procedural
leaf follows the last node:

- In chain_write_end and chain_fill_end the shader ignores the candidate, so
  the ray must pop back into block 0 before it can end. Every spill write
  (or fill) fails, and the error must end the ray with its stack code.
- In chain_write_log the candidate comes straight after the spill, and in
  chain_fill_log it is taken by the pop that empties the ring's newer half,
  which starts the refill of block 0. The shader answers only once the
  memory has accepted that write (or fill read), with end in
  chain_write_log and with accept under TERMINATE_ON_FIRST_HIT in
  chain_fill_log, and the memory holds the response until the final
  response has been accepted. Every one of these errors must be only
  logged.
- In chain_fill_drop the pop that starts the refill takes a node, whose
  pushes claim the free half before the refill is issued, because the
  memory holds the write response of block 0 until the candidate that
  follows the pushes. The refill is then issued and dropped on arrival, and
  the shader answers only after the failed fill has arrived, so the error
  must be only logged although the ray is still walking.

Each hold gives up after ``hold_max`` cycles (5,000), so a unit that never
issues the transfer, or that waits for it before its final response, ends
the case with a count below its minimum instead of a hang. Every chain case
requires the event of all of its 48 rays.

The stack limit cases also run every ray along the chain's axis, so all
rays of a loop case take the same walk:

- In the loop cases two lead nodes are followed by a loop of two nodes, the
  second of which points back at the first. A trip of two visits pushes one
  entry (loop_push1_*) or three (loop_push3_*), so the stack reaches 256
  entries after about 514 or 172 visits. Every ray must end with
  VISIT_LIMIT, which the key ``expect_status`` checks for each ray at the
  port and in the model. The lines stay cached, so a ray walks for up to
  about 120,000 cycles without a read or a response, and these cases raise
  the watchdog to 100,000 cycles (visit limit 1,000) and 250,000 (4,096).
- deep_overflow is a chain of 100 nodes. A ray that meets x <= 0 pushes
  three entries a node and the others push one. The first kind reaches 255
  entries after node 84 (counted from zero), keeps only the farthest child
  of node 85 and drops every later push. The pushed children of nodes 83 to
  86 are procedural leaves numbered 0x100 x node + slot, so the candidates
  show which pushes were kept. These rays must end with STACK_OVERFLOW and
  the others with HIT. A third of the rays terminate on first hit, and the
  shader answers at random, so the overflow code is also given at a commit
  that terminates the ray and at an ``end`` command.
- deep_overflow_blas is a chain of 126 nodes that ends at an instance. A ray
  that pushes two entries a node enters the BLAS with the boundary at 251,
  so its BLAS stack starts at 256 and the three pushes of the BLAS root are
  dropped, although 254 entries would fit. Those rays must end with
  STACK_OVERFLOW, the rays that push one entry a node with HIT.

The window cases place the spill area across the end of the window with the
scene key ``spill_in_window``, the number of bytes of the spill area that
lie inside the window (a multiple of 128). The window then ends inside one
slot's 1 KB, or between two slots when the number is a multiple of 1,024, or
at the spill base when it is zero. Every other case leaves the spill area
inside the window.

A ray's slot decides which of its blocks lie outside, and the unit picks the
slot, so the model first walks each ray as if every block were inside. The
ray's first response (a candidate or its final response) names its slot.
When that walk writes a block outside the window in that slot, the testbench
walks the ray again for its slot and replaces its candidates, ending, events
and visit counts. The model writes a block where the specification says it
is first written (Stack spill and fill), and ends the walk as follows:

- The ray ends with WINDOW at its next step, with info 0 and no hit fields.
  The model counts the line whose result ends the ray as delivered, and the
  testbench also accepts the visit counters without it.
- When the step that spills also ends the ray (the visit limit, or
  NESTED_INSTANCE), the ray keeps that ending, and a WINDOW log entry with
  the block address is allowed but not required.
- When the ray's next line lies outside the window or gets a read error, the
  ray keeps that ending, and a WINDOW log entry with the block address is
  required.
- When an AXI error of the ray's own stack ends it instead, the WINDOW entry
  with the block address is allowed but not required, as for the other stack
  errors above.

The chains of the window cases run every ray along the chain's axis, and a
ray that meets x <= 0 pushes more entries a node than the others, so the
depth at which each ray meets a block outside the window is known:

- window_spill_deep is the chain of deep_overflow. The window ends after
  block 7 of slot 128, so a ray in slot 128 spills blocks 0 to 7 and ends at
  node 27 or 81, and rays in later slots end at node 6 or 17. Rays in earlier slots still overflow or hit. The case needs
  the unit to spread its 320 rays over slots on both sides of slot 128,
  and its minimum counts fail it otherwise.
- window_spill_blas is a chain of 22 nodes into an instance. The window ends
  after block 3 of slot 3. A ray in slot 3 that pushes two entries a node
  spills blocks 0 to 3, enters the BLAS at depth 43 with its stack at 48,
  and the BLAS root's first push spills block 4 out of the window, so it
  ends with WINDOW at the leaf line.
- window_spill_all has no spill area inside the window. The chain of 14
  nodes makes a ray that pushes one entry a node enter the BLAS at depth 13,
  so it meets block 0 at its BLAS root, and the others meet it in the TLAS.
- window_spill_limit has a visit limit of 17. A ray that pushes one entry a
  node spills block 0 at node 16, where the next node needs visit 18, so
  those rays must end with VISIT_LIMIT.
- window_spill_read puts a read error on node 6. A ray in a slot past 63
  that pushes three entries a node spills block 0 at node 5 and must end
  with AXI_READ for node 6 and a WINDOW log entry.
- window_spill_open has every ray push three entries a node, and the window
  ends after block 3 of slot 0. Write responses come 800 to 2,800 cycles
  late, so a ray in slot 0 still has its writes of blocks 0 to 3 open when
  block 4 ends it at node 17.

The keys ``expect_min_window_end`` and ``expect_min_window_log`` give the
least number of rays that end with WINDOW at a spill, and of rays that keep
their own ending beside a spill fault, and ``expect_min_window_after_spill``
the least number of WINDOW endings after spills inside the window.
``expect_min_spill_writes`` and
``expect_min_fill_reads`` make sure that the rays in slots inside the window
still spill and fill.

The wide cases build their structures of quantized eight-wide nodes. The
scene keys ``tlas_format`` and ``blas_format`` take ``fp32``, ``wide`` or
``mixed`` (for the BLASes a list, used in turn), and ``wide_mix`` is the share
of wide nodes in a mixed tree. The generator builds each tree of FP32 nodes
and folds it into wide nodes. Every quantized child box contains the FP32 box
it came from, so clean scenes still get the brute-force check. The keys
``wide_bad_origin``, ``wide_exp``, ``wide_mask``, ``wide_inverted``,
``wide_window_refs`` and ``wide_loops`` break that many wide nodes with a NaN
or infinite origin, an exponent of -128 or 127, a valid mask of 0x00 or
0xFF, an inverted child, a reference outside the window, or a reference back
to the root. Nothing in a node line is an error, so every ray must still
match the model.

An inverted child can only be entered where the outward rounding of its two
planes bridges the gap between them, which needs a grid whose origin is large
against its step. ``wide_small_step`` gives that many wide nodes, shallowest
first, such a grid on one axis. The origin moves to the middle of the node's
grid and the step to 2^40 below the origin, so every child becomes a slab one
or two XF units thick across the node on that axis, and one child there gets
qlo 5 and qhi 4. A ray that crosses the slab inside that child's other two
intervals enters it.

The loop and deep scenes take ``tlas_format = wide`` for chains of wide
nodes that push up to seven entries a node:

- In wide_loop_push7_limit1000 and wide_loop_push7_limit4096 two lead nodes
  are followed by one wide node that takes itself as its nearest child and
  pushes seven entries a trip, so the stack reaches 256 entries after about
  40 visits. Every ray must end with VISIT_LIMIT.
- wide_deep_overflow is a chain of 60 wide nodes. A ray that meets x <= 0
  pushes seven entries a node and must end with STACK_OVERFLOW, and the
  others push one and hit.
- wide_deep_overflow_blas is a chain of 36 wide nodes into an instance. A
  ray that pushes seven entries a node enters the wide BLAS root at depth
  251, so its BLAS stack starts at 256 and the root's seven pushes are
  dropped.

The keys ``expect_min_wide``, ``expect_min_inverted``,
``expect_min_inverted_entered`` and ``expect_min_pushes`` are checked by the
model's self-check, which ``make test`` runs on every case before the
simulations. The key ``ray_mask_zero`` gives that share of the rays a mask
of zero.

The motion cases build a share of the instances as motion records with the
scene key ``motion``. ``motion_shape`` picks the pair of matrices: ``turn``
is a 90 degree turn about z, ``mirror`` runs from the identity to a mirror of
one axis and is singular at time 0.5 alone, ``equal`` repeats M0 as M1,
``bad_m1`` puts a NaN or an infinity in M1 only, and ``mixed`` draws from all
of them and from random rotations, scales and translations at both ends.
``ray_time`` sets the rays' times (``zero``, ``one``, ``negzero``, ``half``,
``random``, ``mirror`` for 0.5 and the four floats nearest to it, or
``mixed``). The generator bounds each motion instance over the whole frame,
as Well-formed scenes requires, so the opaque cases keep the brute-force
check at each ray's own time. No key places rays at one chosen time such as
0.25, so motion_turn draws random times, and each of its rays is checked
by brute force at its time. ``line_share`` makes that share of motion
record lines also reachable as a static record half and as a triangle
line, and ``motion_mismatch`` gives that share of instance references the
other kind than the record they name. ``bad_time`` gives that share of the
rays a NaN, infinite or out-of-range time, and the ``malformed`` rays
carry bad times among their other faults.

The testbench drives each ray's time from the model and checks the 5-bit
status of every response, the 5-bit code of every log entry and
ERR_COUNT_TIME beside the other error counters. The keys
``expect_min_motion_entered``, ``expect_min_motion_bad_interpolated`` and
``expect_min_motion_bad_m1`` give the least number of checked rays whose
walk entered a motion instance, met one that only its interpolated matrix
makes bad, or met one that is bad by a non-finite M1.

Binning is on from reset, so every case runs through the bin buffer. The
setup reads BIN_CTRL and BIN_SKIP against the reset values of the register
header, writes CELL_EXP through byte lane 1 alone and restores the reset
value. A case changes the registers with the keys ``bin_mode`` (``off``,
``cell``, ``cell_octant`` or 0 to 3), ``bin_cell_exp`` and ``bin_skip``,
which the setup writes and reads back. The keys ``bin_write_K_rays`` and
``bin_write_K_cycle`` make write K under traffic, once that many case rays
were accepted or that many cycles after the setup, with
``bin_write_K_mode``, ``bin_write_K_cell_exp`` and ``bin_write_K_skip``.
Each write must be taken and read back, and a write that the case never
makes fails it. ``expect_min_bin_writes_in_flight`` is the least number of
register writes made while rays were in flight.

Every case reads STATUS every 128 cycles (key ``status_poll``) and fails
when a read shows:

- more than 256 bin buffer entries or slots in use,
- IDLE beside a claimed entry or a slot in use,
- 256 entries while ``ray_ready`` was high in both the setup and the access
  cycle of the read. The check accepts either cycle, although the
  specification gives the setup cycle.

At the end of every case STATUS must show IDLE with no entry and no slot in
use. PERF_BIN_RAYS must not exceed the good rays accepted since the last
reset. PERF_BIN_TURNS must be zero when PERF_BIN_RAYS is, and otherwise lie
between PERF_BIN_RAYS / 32 (rounded up) and PERF_BIN_RAYS, because every
turn releases 1 to 32 rays of its bin and every ray in a bin is released
before the unit is idle.

The testbench keys every good case ray at its acceptance with the reference
model's ``xrt_bin_key`` under the BIN_CTRL value last written, and
``expect_min_bins`` and ``expect_max_bins`` bound the number of bins that
the case rays reach. The scene key ``origin_cells`` = n moves every ray's
origin into one of n cells of 2^``origin_cell_exp`` on each axis, counted
from the cell of the scene's lower corner, and keeps the point the ray aims
at. bin_one_cell uses one cell and bin_every_cell 4 x 4 x 4.

``resp_stall`` holds ``resp_ready`` low for that many cycles after every
``resp_stall_gap`` cycles (2,000 unless given). ``expect_min_bin_full`` is
the least number of STATUS reads that find the buffer full while
``ray_ready`` is low, and ``expect_min_bin_entries`` the least largest
BIN_ENTRIES read. With ``reset_bin_entries`` the mid-traffic resets of a case
wait for a STATUS read with at least that many entries, and the reset comes
in the cycle of that read. A case fails when one of its resets is never
made.

window_after_accept runs one trial a ray. Once the unit has been idle for 16
to 63 cycles, a write of the window base, the window limit, the spill base
or INVALIDATE must be taken and reads back, and the old value is restored.
The testbench then presents a ray and the setup phase of a write to the same
register in one cycle, so the write's access phase falls in the cycle after
the acceptance. The write must get PSLVERR and the register must keep its
value. A ray that the idle unit does not accept at once fails the trial. The
trials take the four registers in turn, and 30% of the rays are malformed,
so some writes meet the cycle in which a bad ray is screened.

The bin order cases check the release order ray by ray. Each of the
``bin_rounds`` rounds first fills all 256 slots with rays that stop on a
candidate whose answer the testbench holds back, then loads up to 256 good
rays into the bins (``bin_round_K_rays``, with ``_tail`` rays accepted
while the round drains) and frees one slot at a time. Each freed slot must
take exactly one ray, whose candidate names it. The expected ray comes from
a model of the release order rule in the testbench's DPI library, which
keys rays with the reference model's ``xrt_bin_key`` and chooses turns with
its ``xrt_bin_choice``, and a double-precision key is compared with the
model's key for every ray. The keys ``_origin_exp``, ``_edges``,
``_repeat`` and ``_malformed`` shape the round's origins, ``_mode``,
``_cell_exp`` and ``_skip`` set the registers at its start, and
``_write_at`` and ``_drain_at`` with their ``_write_*`` and ``_drain_*``
values write them in the load and in the drain. ``_reset_at`` resets the
unit with rays in the buffer. In these cases the testbench also checks
``ray_ready`` in every cycle against the claimed entries, SLOTS_IN_USE after
every release, and PERF_BIN_RAYS and PERF_BIN_TURNS exactly at the end of
each round, and with ``bin_probe`` it reads STATUS next to acceptances of
good and bad rays. ``expect_min_bin_order_*`` and ``expect_min_bin_turns_*``
give the least number of checks and of turns of each kind (skip override,
fullest bin, epoch end, tie) that a case must reach.

In every case the turn monitor ``tb_turns`` follows each released ray from
the bin buffer to its slot and fails the case when the rays of one turn, or
a ray released without a turn, take two age classes at their first push, or
when the class does not move on after every 32 rays released since reset.
It reaches into the bin buffer, traversal control and the scheduler by
hierarchical names.

Targets
-------

``make test`` prints each target of the requirements with the figure that
the named case measured. A missed target fails the run unless the
known-issues list names it, and a figure that is missing always fails it.
The visits per cycle of bench are the lines delivered to the three pipes
(PERF_VISITS_BOX, PERF_VISITS_TRI and PERF_VISITS_XFORM) over the cycles of
the run. Every triangle of bench is opaque and no line of it fails, so no
line is read again after a candidate, and these are the visits that
VISIT_LIMIT counts.

========================  ================  ===============  ==================================
Target name               Limit             Case             Figure
========================  ================  ===============  ==================================
visits_per_cycle          at least 0.8      bench            visits per cycle, counting node
                                                             lines, triangle lines and instance
                                                             records, as VISIT_LIMIT counts them
malformed_good_ray_ratio  at least 0.9      bench_malformed  good rays per cycle against bench
instance_latency          at most 40        latency          maximum cycles from instance
                                                             record to first BLAS lookup
exit_latency              at most 4         latency          maximum cycles from BLAS exit to
                                                             next TLAS lookup
instance_latency_loaded   at most 40        bench            the same maximum, printed with
                                                             median and 99th percentile
exit_latency_loaded       at most 4         bench            the same maximum, printed with
                                                             median and 99th percentile
wide_rays_per_kcycle      at least the      bench_wide       rays per 1,000 cycles
                          figure of
                          bench
instance_latency_static   at most 40        motion_latency   maximum uncontended cycles from a
                                                             static record to first BLAS lookup
instance_latency_motion   at most 40        motion_latency   the same from a motion record
instance_latency_starved  at most 40        motion_latency   the same, over the samples with a
                                                             starvation pick in the wait
exit_latency_uncontended  at most 4         motion_latency   maximum uncontended cycles from
                                                             BLAS exit to next TLAS lookup
thin_rays_per_kcycle      at least the      bench_thin       rays per 1,000 cycles
                          figure of
                          bench_thin_aabb
thin_node_visits_per_ray  below the         bench_thin       node visits per ray
                          figure of
                          bench_thin_aabb
bounce_rays_per_kcycle    above the         bench_bounce     rays per 1,000 cycles
                          figure of
                          bench_bounce_off
bounce_lines_per_ray      below the         bench_bounce     lines read per ray
                          figure of
                          bench_bounce_off
========================  ================  ===============  ==================================

The latency monitor marks a BLAS exit as uncontended when no other express
ray was waiting at the decision of traversal control, and no other ray's
lookup took S1 before its own, except one starvation pick. A BLAS entry
must also have had the replay path to itself: no other ray waited on its
record read, and no other line read completed from 8 cycles before the
record's last beat to the decision. A sample counts as starved when the
scheduler's starvation pick (``take_starve``) comes in a cycle from the
decision to the ray's lookup. motion_latency sends a ray about every 500
cycles, so only a few rays are in flight, and it fails when one of its four
maxima is above its limit or has no sample. The monitor also prints the
maxima of every sample and the cycles from the record's last beat to the
entry decision for each kind, without a limit.

Cases bench and bench_wide run the same instances, BLASes and rays, in FP32
nodes and in wide nodes, and each prints its rays per 1,000 cycles, node
visits per ray and bytes read per ray. Visits per cycle is the wrong
measure for the wide build, because it reads fewer node lines per ray while
the record and triangle reads stay. Its target is therefore that it carries
at least the rays per 1,000 cycles of bench, measured in the same run.

bench_thin and bench_thin_aabb build one scene of thin strips twice, with
oriented BLAS nodes and with every node axis-aligned, from the same
triangles, topology and rays. The oriented build must make fewer node visits
per ray and carry at least the rays per 1,000 cycles of the axis-aligned
build in the same run. The model counts the box visits of oriented nodes,
and a case whose ``expect_min_oriented`` is not reached fails.

bench_motion runs the benchmark with every instance a motion record and
random ray times. It has no target, and the report prints its rays per
1,000 cycles and bytes read per ray beside those of bench. Visits per cycle
stays a target of bench alone.

bench keeps its target of 0.8 visits per cycle with binning at the
reset values. bench_off runs the same rays with binning off and has no
target. The report prints its visits per cycle, rays per 1,000 cycles,
lines and bytes read per ray and hit rate beside those of bench.

bench_bounce and bench_bounce_off run the bounce rays with binning at the
reset values and off. The binned case must read fewer lines per ray and
carry more rays per 1,000 cycles than bench_bounce_off in the same run, and
the report prints the hit rate and bytes read per ray of both. Lines read
are the node and record reads at the AXI port, and the hit rate counts the
lookups without a read of their own, (PERF_CACHE_HITS + PERF_CACHE_MISSES -
lines read) / (PERF_CACHE_HITS + PERF_CACHE_MISSES), as the cache model
counts it.

A run of ``make test`` on the release 1.3 RTL passed 84 of the 85 cases
(75 cases and 10 benchmark cases). Case wide_deep_tlas stopped on the
assertion of the XF reciprocal that a zero result has a zero fraction,
which checked the pipe's random start-up state. The check now waits for
the pipe to fill, and the case passes. The figures of that run:

=====================================  ===============  ================
Figure                                 Case             Value
=====================================  ===============  ================
visits per cycle                       bench            0.833
rays per 1,000 cycles                  bench            17.57
rays per 1,000 cycles                  bench_wide       22.30
rays per 1,000 cycles                  bench_motion     13.34
rays per 1,000 cycles                  bench_thin       18.83
rays per 1,000 cycles                  bench_thin_aabb  9.66
node visits per ray                    bench_thin       27.12
node visits per ray                    bench_thin_aabb  32.84
bytes read per ray                     bench            1,395.7
bytes read per ray                     bench_motion     2,207.9
wait from ready to pick, median        bench            5
wait from ready to pick, max           bench            1,667
instance record to BLAS lookup, max    latency          38
static record, uncontended max         motion_latency   39
motion record, uncontended max         motion_latency   38
with a starvation pick, max            motion_latency   39
BLAS exit, uncontended max             motion_latency   4
=====================================  ===============  ================

A run with the coverage instruments passed 84 of the 85 cases and met
every target above. Case orient_resume_evicted found 4 resumed candidates
whose line had been evicted, against its minimum of 5. Its scene now has
twice the rays and four times the instances, and it then found 30 in the
instrumented build.

A run of ``make test`` on the binning RTL passed all 97 cases and met every
target but the two of bench_bounce, which the known-issues list names. The
figures of that run:

=====================================  ================  ========
Figure                                 Case              Value
=====================================  ================  ========
visits per cycle                       bench             0.831
visits per cycle                       bench_off         0.840
rays per 1,000 cycles                  bench             17.52
rays per 1,000 cycles                  bench_off         17.70
rays per 1,000 cycles                  bench_malformed   17.60
rays per 1,000 cycles                  bench_wide        21.95
rays per 1,000 cycles                  bench_motion      13.17
rays per 1,000 cycles                  bench_thin        18.08
rays per 1,000 cycles                  bench_thin_aabb   9.77
rays per 1,000 cycles                  bench_bounce      33.56
rays per 1,000 cycles                  bench_bounce_off  33.89
lines read per ray                     bench             13.65
lines read per ray                     bench_off         13.93
lines read per ray                     bench_bounce      1.64
lines read per ray                     bench_bounce_off  1.49
bytes read per ray                     bench             1,366.3
bytes read per ray                     bench_off         1,399.2
bytes read per ray                     bench_bounce      168.0
bytes read per ray                     bench_bounce_off  152.4
hit rate                               bench             71.56%
hit rate                               bench_off         71.09%
hit rate                               bench_bounce      92.12%
hit rate                               bench_bounce_off  92.84%
wait from ready to pick, median        bench             5
wait from ready to pick, max           bench             1,677
instance record to BLAS lookup, max    latency           38
BLAS exit to TLAS lookup, max          latency           3
static record, uncontended max         motion_latency    39
motion record, uncontended max         motion_latency    39
with a starvation pick, max            motion_latency    37
BLAS exit, uncontended max             motion_latency    4
=====================================  ================  ========

The good-ray ratio of bench_malformed against bench is 1.005. With binning
off the turns of bench release 32 rays each (129 turns for 4,095 rays in
bins), and at the reset values 8.3 (492 turns).

Once the scheduler's epoch counted every ray that takes a slot, the
instrumented run of a make ci rehearsal passed all 102 cases, the five bin
order cases among them, and met every target but the lines read a ray of
bench_bounce. A plain run of the benchmark and latency cases gave the same
figures:

=====================================  ================  ========
Figure                                 Case              Value
=====================================  ================  ========
visits per cycle                       bench             0.832
visits per cycle                       bench_off         0.836
rays per 1,000 cycles                  bench             17.55
rays per 1,000 cycles                  bench_off         17.62
rays per 1,000 cycles                  bench_malformed   17.86
rays per 1,000 cycles                  bench_wide        22.13
rays per 1,000 cycles                  bench_motion      13.13
rays per 1,000 cycles                  bench_thin        18.07
rays per 1,000 cycles                  bench_thin_aabb   9.76
rays per 1,000 cycles                  bench_bounce      33.81
rays per 1,000 cycles                  bench_bounce_off  33.51
lines read per ray                     bench             13.62
lines read per ray                     bench_off         13.93
lines read per ray                     bench_bounce      1.60
lines read per ray                     bench_bounce_off  1.51
bytes read per ray                     bench             1,363.3
bytes read per ray                     bench_off         1,398.7
bytes read per ray                     bench_bounce      163.7
bytes read per ray                     bench_bounce_off  155.0
hit rate                               bench             71.60%
hit rate                               bench_off         71.09%
hit rate                               bench_bounce      92.30%
hit rate                               bench_bounce_off  92.72%
wait from ready to pick, median        bench             5
wait from ready to pick, max           bench             1,620
instance record to BLAS lookup, max    latency           38
BLAS exit to TLAS lookup, max          latency           3
static record, uncontended max         motion_latency    39
motion record, uncontended max         motion_latency    39
with a starvation pick, max            motion_latency    37
BLAS exit, uncontended max             motion_latency    4
=====================================  ================  ========

With the six re-read cases added and the rest of a line read again without a
visit, the instrumented run of a make ci rehearsal passed all 108 cases with
every figure above unchanged. The four-state simulator passed every case of
the list (``make test-top-four-state``), the longest, deep_stack, in 41 s.

The good-ray ratio of bench_malformed against bench is then 1.018.

Cycle counts and the build
~~~~~~~~~~~~~~~~~~~~~~~~~~

In release 1.3 the instrumented build took 210,702 cycles for
bench_malformed, where the plain build took 205,625. Every case starts from
random values of the flops that are not reset, drawn from the simulator's
seed (``+verilator+seed``, which ``run_top.sh`` sets to the case seed, or to
``TB_SIM_SEED`` where that is set). We ran bench and bench_malformed on the
release 1.3 RTL in the plain build with seeds 2024, 7 and 99. Each case took the same number of cycles with every
seed (233,181 and 205,625), with the same visits and bytes read, so no state
that is not reset steers their timing. The binning RTL gives the same
result: 233,764 and 208,766 cycles with each of the three seeds.

The difference came from the testbench. It took every random choice
(resume delays, the order of read beats, write response delays and the
ready draws) from the simulator's own generator, and the shader model drew
its ray gap inside the condition that decides whether a ray may be sent at
all. The plain build evaluates that draw in every cycle in which the shader
has no ray to present, the instrumented build only where the condition
needs it. From the first such cycle on, the two builds therefore drew
different numbers for everything else. The first response that differs is
the final response of the ray sent in the first cycle after reset (cycle 37
in the plain build, 40 in the instrumented one), and a plain build whose
draw function also printed each value took the instrumented build's 210,702
cycles.

The testbench now draws from its own streams in the DPI library, one for
the shader model, one for the memory and one for resets and directed
trials, seeded from the case seed, and no draw sits inside a condition. The
stimulus differs from that of release 1.3, so the figures of release 1.4
are not comparable cycle for cycle with the release 1.3 figures above.

``make build-check`` runs 14 cases in the plain build and compares every
line that they print, the simulator's own report aside, with the same cases
in the instrumented build. In ``make ci`` it takes the case logs that the
coverage check leaves and builds and runs only the plain side. The cases
reach the malformed mix, bin register writes under traffic, resume delays
and duplicate resumes, late write responses, read error beats, motion,
oriented and wide scenes, and resets under traffic. A case fails the check
when any line differs, when either build fails it or lacks one of the
figures the check needs, or when the plain run has line coverage data or
the instrumented run has none. A draw that only the instrumented build
makes, planted in a copy of the testbench as a deliberate test fault, made
all 14 cases differ.

Binning study
-------------

We ran the bin rule in the cache model to choose the reset values of
BIN_CTRL and BIN_SKIP and the buffer depth. The model replays the reference
model's line trace of every ray through the cache, the miss registers and
the read bus, with 256 slots and the read policy of ``make bench`` (one
lookup a cycle, 100 cycles from a lookup to the ray's next one, 128 miss
registers, reads of 400 cycles plus their beats on a 32-byte bus, instance
records read as 64-byte halves and never installed). With a ``--bin``
option the rays no longer fill the slots at once. They are accepted in
request order, one a cycle while a buffer entry is unclaimed, keyed by
``xrt_bin_key`` of the reference model, and they take free slots in the
order of the bin rule. The buffer is modelled cycle by cycle at the model's
own timing:

- A ray is keyed in its acceptance cycle, enters its bin in the next cycle
  and is counted there from the cycle after.
- A ray that finds the buffer empty, no turn in progress, no release in the
  cycle before and a slot free is released at once and starts no turn.
- A turn releases the head of one bin, one ray a cycle while a slot is free,
  and ends after the release that makes the count of released rays a
  multiple of 32 or that empties the bin. A ray appended in the cycle of the
  last release keeps the turn going.
- The choice is made from the counts, skip counters and current bin of the
  cycle before the turn's first release, and a turn starts only after a
  cycle without a release, so every turn change costs one release cycle.
  The 4-bit skip counters, the override by BIN_SKIP and the fullest bin
  with ties to the lower index are as specified.
- A slot freed in a cycle can be taken from the next one, and a released
  ray makes its first lookup in the cycle after its release.

The registers are not written during a run and every ray is good, so no ray
is retired at intake. The figures below were produced by ``make
bin-study``, which runs ``xrt_cache_sim --inst=none --inst-half --mshr=128
--loop=100`` with ``--bin=MODE --bin-cell-exp=N --bin-skip=N
--bin-depth=N`` for every row on the cases bench and bench_bounce and
prints one ``BIN`` line a row. It takes about 2 minutes on one core.

Hit rate counts the lookups without a read of their own, lines and bytes
are those read per ray, and rays is the model's estimate of rays per 1,000
cycles over the whole run. The row "no buffer" is the model without the
buffer, where the first 256 rays take their slots at once. OFF does not
depend on CELL_EXP or BIN_SKIP. The rays of bench start anywhere in the
scene and aim at a random point in it. The rays of bench_bounce leave 32
small patches of instance surfaces in warps of 32 rays, 4 warps a patch,
with the warps in a shuffled order. The CELL_EXP values run from the patch
size (2^-2) past the spacing of the instances (3 units) to cells of 32
units.

Case bench:

===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======
Setting                          256 entries                        512 entries
-------------------------------  ---------------------------------  ---------------------------------
MODE         CELL_EXP  BIN_SKIP  hit rate  lines   bytes    rays    hit rate  lines   bytes    rays
===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======
no buffer                        70.41%    14.04   1,413.6  18.03
OFF                              70.37%    14.06   1,416.0  18.00   70.37%    14.06   1,416.0  18.00
CELL         -2        0         70.45%    14.02   1,411.7  18.02   70.45%    14.02   1,412.4  17.80
CELL         -2        8         70.37%    14.06   1,416.5  18.03   70.35%    14.07   1,417.1  17.93
CELL         -2        15        70.33%    14.08   1,417.6  18.13   70.42%    14.03   1,414.0  18.24
CELL         -1        0         70.35%    14.06   1,416.5  17.95   70.40%    14.04   1,413.8  17.65
CELL         -1        8         70.48%    14.00   1,410.3  18.38   70.46%    14.02   1,410.0  17.93
CELL         -1        15        70.27%    14.10   1,421.8  17.95   70.36%    14.06   1,416.9  17.71
CELL         0         0         70.67%    13.91   1,398.2  18.43   70.59%    13.95   1,404.0  17.85
CELL         0         8         70.56%    13.97   1,406.0  17.99   70.45%    14.02   1,410.8  18.07
CELL         0         15        70.47%    14.01   1,410.2  17.86   70.57%    13.96   1,403.2  18.30
CELL         1         0         70.47%    14.01   1,410.7  17.63   70.49%    14.00   1,410.0  17.68
CELL         1         8         70.52%    13.99   1,408.1  18.09   70.41%    14.04   1,413.3  17.64
CELL         1         15        70.43%    14.03   1,412.1  17.21   70.64%    13.93   1,401.8  17.86
CELL         2         0         70.43%    14.03   1,413.4  18.12   70.60%    13.95   1,404.8  17.87
CELL         2         8         70.52%    13.99   1,407.8  17.99   70.54%    13.98   1,406.8  17.99
CELL         2         15        70.59%    13.95   1,404.0  18.32   70.55%    13.97   1,406.5  17.87
CELL         3         0         70.73%    13.88   1,395.7  17.97   71.07%    13.73   1,377.4  17.79
CELL         3         8         70.83%    13.84   1,391.3  18.14   70.92%    13.80   1,384.4  17.46
CELL         3         15        70.86%    13.82   1,389.4  17.69   70.88%    13.81   1,387.1  18.15
CELL         4         0         70.72%    13.89   1,396.5  17.96   71.12%    13.70   1,374.5  17.63
CELL         4         8         71.08%    13.72   1,376.4  18.07   71.14%    13.69   1,373.4  17.84
CELL         4         15        70.87%    13.82   1,388.3  18.05   71.11%    13.70   1,374.5  17.69
CELL         5         0         70.89%    13.81   1,385.6  18.05   71.37%    13.58   1,358.8  18.79
CELL         5         8         70.97%    13.77   1,382.2  18.46   71.41%    13.56   1,356.6  18.57
CELL         5         15        71.04%    13.74   1,377.4  18.00   71.35%    13.59   1,360.1  18.20
CELL_OCTANT  -2        0         70.51%    13.99   1,407.9  18.46   70.86%    13.83   1,389.4  17.97
CELL_OCTANT  -2        8         70.51%    13.99   1,407.5  17.93   70.73%    13.89   1,395.0  17.90
CELL_OCTANT  -2        15        70.54%    13.98   1,406.6  17.66   70.72%    13.89   1,396.0  17.91
CELL_OCTANT  -1        0         70.52%    13.98   1,407.9  18.37   70.79%    13.86   1,392.9  18.08
CELL_OCTANT  -1        8         70.61%    13.94   1,402.2  18.34   70.71%    13.89   1,395.3  18.40
CELL_OCTANT  -1        15        70.57%    13.96   1,404.0  17.31   70.85%    13.83   1,388.5  18.41
CELL_OCTANT  0         0         70.63%    13.93   1,400.5  17.95   70.75%    13.87   1,393.8  18.20
CELL_OCTANT  0         8         70.45%    14.02   1,411.3  18.19   70.69%    13.90   1,396.6  18.06
CELL_OCTANT  0         15        70.54%    13.98   1,406.2  18.30   70.75%    13.88   1,394.1  18.11
CELL_OCTANT  1         0         70.52%    13.99   1,408.0  17.97   70.74%    13.88   1,394.3  17.83
CELL_OCTANT  1         8         70.45%    14.02   1,411.3  18.00   70.78%    13.86   1,393.0  17.83
CELL_OCTANT  1         15        70.58%    13.96   1,402.5  18.36   70.82%    13.84   1,389.4  17.92
CELL_OCTANT  2         0         70.61%    13.94   1,401.0  18.46   70.85%    13.83   1,387.8  18.21
CELL_OCTANT  2         8         70.58%    13.96   1,403.5  18.19   70.74%    13.88   1,394.9  18.26
CELL_OCTANT  2         15        70.59%    13.95   1,402.9  17.98   70.74%    13.88   1,394.0  18.15
CELL_OCTANT  3         0         70.51%    13.99   1,407.5  17.97   70.85%    13.83   1,388.2  17.65
CELL_OCTANT  3         8         70.61%    13.94   1,402.1  18.11   70.75%    13.88   1,394.1  18.28
CELL_OCTANT  3         15        70.53%    13.98   1,406.1  18.08   70.74%    13.88   1,393.2  17.78
CELL_OCTANT  4         0         70.58%    13.95   1,403.5  18.21   70.78%    13.86   1,392.5  17.87
CELL_OCTANT  4         8         70.54%    13.98   1,406.5  17.81   70.88%    13.82   1,386.8  18.46
CELL_OCTANT  4         15        70.68%    13.91   1,398.5  18.13   70.79%    13.86   1,390.3  18.09
CELL_OCTANT  5         0         70.49%    14.00   1,407.7  17.60   70.72%    13.89   1,395.5  18.29
CELL_OCTANT  5         8         70.60%    13.95   1,402.2  17.94   70.92%    13.80   1,383.6  18.22
CELL_OCTANT  5         15        70.57%    13.96   1,405.3  17.52   70.94%    13.78   1,383.9  17.82
===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======

Case bench_bounce:

===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======
Setting                          256 entries                        512 entries
-------------------------------  ---------------------------------  ---------------------------------
MODE         CELL_EXP  BIN_SKIP  hit rate  lines   bytes    rays    hit rate  lines   bytes    rays
===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======
no buffer                        92.47%    1.56    159.5    33.32
OFF                              92.48%    1.56    159.5    33.46   92.48%    1.56    159.5    33.46
CELL         -2        0         91.08%    1.85    188.8    32.74   90.90%    1.89    194.0    33.18
CELL         -2        8         91.31%    1.80    183.2    32.92   90.88%    1.89    193.8    33.58
CELL         -2        15        91.38%    1.79    182.2    33.36   91.18%    1.83    187.5    33.26
CELL         -1        0         91.45%    1.78    181.3    34.08   91.39%    1.79    183.1    35.27
CELL         -1        8         91.66%    1.73    175.9    33.39   91.25%    1.82    186.7    34.62
CELL         -1        15        91.49%    1.77    180.0    32.85   91.28%    1.81    186.1    35.18
CELL         0         0         91.58%    1.75    177.9    33.70   91.40%    1.79    182.7    33.57
CELL         0         8         91.65%    1.73    176.8    33.22   91.43%    1.78    181.8    34.15
CELL         0         15        91.51%    1.76    180.0    34.03   91.49%    1.77    181.1    32.86
CELL         1         0         91.44%    1.78    182.3    33.33   91.36%    1.79    184.4    34.17
CELL         1         8         91.61%    1.74    177.5    33.41   91.40%    1.79    183.5    32.62
CELL         1         15        91.73%    1.72    175.1    32.91   91.55%    1.76    180.0    33.16
CELL         2         0         91.70%    1.72    176.1    33.03   91.57%    1.75    179.5    34.54
CELL         2         8         91.80%    1.70    173.2    33.16   91.52%    1.76    180.6    33.25
CELL         2         15        91.78%    1.71    174.5    32.92   91.57%    1.75    179.8    32.79
CELL         3         0         91.65%    1.73    177.0    32.74   91.40%    1.79    183.7    32.74
CELL         3         8         91.87%    1.69    172.2    33.10   91.60%    1.75    179.4    32.66
CELL         3         15        91.85%    1.69    173.2    32.90   91.48%    1.77    181.6    33.12
CELL         4         0         91.39%    1.79    183.3    33.00   91.26%    1.81    187.2    32.74
CELL         4         8         91.90%    1.68    172.0    33.54   91.48%    1.77    181.3    33.26
CELL         4         15        92.02%    1.66    168.9    33.22   91.79%    1.70    174.8    33.69
CELL         5         0         91.64%    1.74    177.2    33.34   91.44%    1.78    182.5    34.73
CELL         5         8         91.88%    1.69    172.2    33.65   91.48%    1.77    181.5    34.44
CELL         5         15        91.95%    1.67    170.9    32.76   91.67%    1.73    177.7    32.86
CELL_OCTANT  -2        0         90.14%    2.05    206.3    33.08   89.45%    2.19    223.7    34.81
CELL_OCTANT  -2        8         89.99%    2.08    209.8    33.94   89.35%    2.21    225.9    34.76
CELL_OCTANT  -2        15        90.06%    2.06    208.1    33.53   89.56%    2.17    220.8    34.86
CELL_OCTANT  -1        0         90.11%    2.05    207.9    34.24   89.37%    2.21    226.0    34.82
CELL_OCTANT  -1        8         90.24%    2.03    204.1    32.66   89.72%    2.14    217.5    32.64
CELL_OCTANT  -1        15        90.24%    2.03    204.6    33.25   89.58%    2.16    220.3    33.77
CELL_OCTANT  0         0         90.04%    2.07    209.5    33.66   89.86%    2.11    214.5    35.18
CELL_OCTANT  0         8         90.17%    2.04    206.4    32.98   89.93%    2.09    212.9    34.21
CELL_OCTANT  0         15        90.48%    1.98    199.5    33.65   90.03%    2.07    211.0    34.44
CELL_OCTANT  1         0         90.17%    2.04    206.9    33.18   89.69%    2.14    218.9    34.32
CELL_OCTANT  1         8         90.22%    2.03    205.5    33.35   89.77%    2.12    216.7    33.35
CELL_OCTANT  1         15        90.44%    1.99    200.3    33.70   89.93%    2.09    213.5    33.59
CELL_OCTANT  2         0         90.37%    2.00    202.4    33.84   89.86%    2.11    214.8    34.65
CELL_OCTANT  2         8         90.41%    1.99    201.7    32.82   90.07%    2.06    210.4    34.30
CELL_OCTANT  2         15        90.60%    1.95    196.6    33.59   89.99%    2.08    212.5    32.99
CELL_OCTANT  3         0         90.24%    2.03    205.0    33.58   89.80%    2.12    217.0    34.30
CELL_OCTANT  3         8         90.45%    1.98    200.4    33.46   89.87%    2.10    215.5    33.87
CELL_OCTANT  3         15        90.38%    2.00    201.9    33.57   89.91%    2.10    214.1    34.41
CELL_OCTANT  4         0         90.24%    2.03    204.9    33.57   89.86%    2.11    214.7    34.85
CELL_OCTANT  4         8         90.29%    2.02    204.3    33.60   89.92%    2.09    213.9    33.56
CELL_OCTANT  4         15        90.69%    1.93    194.5    33.65   89.89%    2.10    215.1    33.39
CELL_OCTANT  5         0         90.23%    2.03    205.7    33.61   89.83%    2.11    216.8    33.99
CELL_OCTANT  5         8         90.41%    1.99    201.0    33.55   89.95%    2.09    213.1    34.12
CELL_OCTANT  5         15        90.45%    1.98    200.0    33.39   89.97%    2.08    212.5    33.93
===========  ========  ========  ========  ======  =======  ======  ========  ======  =======  ======

On bench every binned row stays within 4.2% below and 0.4% above the
1,416.0 bytes a ray of OFF, and its rays per 1,000 cycles stay between
17.2 and 18.8 against 18.00, with no trend by mode, cell size or skip.

On bench_bounce no mode beats OFF. OFF reads 1.56 lines and 159.5 bytes a
ray. The CELL rows read 5.9% to 21.6% more bytes and the CELL_OCTANT rows
21.9% to 41.7% more, at either depth. Their rays per 1,000 cycles scatter
between 32.6 and 35.3 around 33.46 without a trend. This set reads about 5
of the 32 bytes a cycle that the bus carries, so fewer reads would not
raise its rate much in any case.

We read the loss as follows. The warps of bench_bounce arrive whole, and
with OFF every warp is released in one turn of 32 rays that starts on an
epoch boundary. With a key, warps of several patches share a bin, a turn
ends at an empty bin after fewer than 32 rays (23.8 rays a turn in the
chosen row below, against 32.0 with OFF), and from then on the turns end on
epoch boundaries that no longer fall between warps. A warp is then released
in pieces some turns apart, and a later piece reads its patch's lines
again. The octant key also cuts every warp by direction, and 512 entries
put more warps into each bin.

We chose the binned row that reads least on bench_bounce and does not hurt
bench:

============  ===========  ===================================
Register      Reset value  Setting
============  ===========  ===================================
BIN_CTRL      0x00000401   MODE = CELL, CELL_EXP = 4 (16 units)
BIN_SKIP      0xF          BIN_SKIP = 15
============  ===========  ===================================

It reads 168.9 bytes a ray on bench_bounce (5.9% more than OFF, at 33.22
rays per 1,000 cycles against 33.46) and 1,388.3 on bench (2.0% less than
OFF, at 18.05 rays per 1,000 cycles against 18.00). The rows with CELL_EXP
2 to 5 and BIN_SKIP 8 or 15 lie within 3.5% of it on both sets, less than
the scatter between neighbouring rows, so the choice within that range is
not significant. In the model the chosen row misses both bounce targets of
``make test`` (fewer lines read a ray and more rays per 1,000 cycles for
bench_bounce than for bench_bounce_off), and no row of the study meets the
first.

The buffer stays at 256 entries. With 512 entries every CELL and CELL_OCTANT
row reads more on bench_bounce than with 256, and on bench the second half
saves at most 1.9% of the bytes a ray of OFF, which does not pay for its
area of about 95 kbit.


Testbench cover points
----------------------

Every point lives in module ``tb_cover`` (``dv/tb/tb_cover.sv``), instance
``tb_top.u_cover``. Covergroup bins appear in the coverage data as
``group.coverpoint.bin``, and cover properties as
``tb_top.u_cover.name``. Points marked *model* are sampled when the
reference model reports the event for a ray whose response was checked.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================================  ==================================================  ====================
Corner case                               Cover point                                         Case
========================================  ==================================================  ====================
zero direction component, origin on a     ``cg_model.cp_event.plane_pos_zero`` (model)        zero_dir_planes, wide_planes
slab plane                                ``cg_model.cp_event.plane_neg_zero`` (model)        zero_dir_planes, wide_planes
                                          ``c_ray_dir_pos_zero``, ``c_ray_dir_neg_zero``      zero_dir_planes, wide_planes
reference back to an ancestor, ending     ``cg_model.cp_event.ancestor_ref`` (model)          ancestor_loop, wide_ancestor_loop
at the visit limit                        ``cg_model.cp_event.ancestor_visit_limit``          ancestor_loop, wide_ancestor_loop
spill in flight while another ray's       ``c_spill_open_at_read_error``                      spill_write_error
read error arrives
non-opaque candidate resumed after its    ``cg_model.cp_event.resume_reread_blas``            resume_evicted, wide_resume_evicted
BLAS evicted the node                     ``cg_model.cp_event.resume_reread``                 resume_evicted, wide_resume_evicted
ray mask of zero                          ``c_ray_mask_zero``,                                bad_rays, wide_blas_fp32_tlas
                                          ``cg_status.cp_status.mask_zero``
push dropped at the stack limit, ray      ``cg_model.cp_event.drop_visit_limit`` (model)      loop_push1_limit1000, wide_loop_push7_limit1000
ending at the visit limit
push dropped at the stack limit, ray      ``cg_model.cp_event.drop_stack_overflow`` (model)   deep_overflow, wide_deep_overflow
ending with STACK_OVERFLOW
========================================  ==================================================  ====================

A node line taken twice between two mode changes is a reference back to an
ancestor, because a tree never does so. A resumed candidate counts as evicted
when its line is read from memory again after the resume.

Status codes and log events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cg_status.cp_status`` has one bin for each final status, sampled at the
port: ``hit``, ``miss``, ``bad_origin``, ``bad_direction``,
``zero_direction``, ``bad_interval``, ``bad_flags``, ``mask_zero``,
``visit_limit``, ``window``, ``nested_instance``, ``axi_read``,
``axi_write``, ``stack_overflow`` and ``bad_time``.

``cg_log.cp_code`` has one bin for each code read from the error log (codes
2 to 16), with the same names plus ``bad_matrix`` and ``bad_resume``. The
``bad_time`` bins of both are hit by bad_time_mix.

=================================  ============================================  =================
Event                              Cover point                                   Case
=================================  ============================================  =================
spill write error ends its ray     ``cg_model.cp_event.write_error_end``         chain_write_end
spill write error only logged      ``cg_model.cp_event.write_error_log``         chain_write_log
spill write error after its ray's  ``cg_model.cp_event.write_error_after_end``   chain_write_log
final response
fill read error ends its ray       ``cg_model.cp_event.fill_error_end``          chain_fill_end
fill read error only logged        ``cg_model.cp_event.fill_error_log``          chain_fill_log
fill read error after its ray's    ``cg_model.cp_event.fill_error_after_end``    chain_fill_log
final response
any spill write error response     ``c_write_error``                             spill_write_error
instance rejected by the matrix    ``cg_model.cp_event.bad_matrix``              tlas_opaque
check
=================================  ============================================  =================

Spill blocks outside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These points are sampled at a final response that the model's walk for the
ray's slot accounts for.

=================================  ============================================  =================
Event                              Cover point                                   Case
=================================  ============================================  =================
a spill outside the window ends    ``cg_model.cp_event.window_spill_end``        window_spill_deep
its ray with WINDOW
the same, after the ray spilled    ``cg_model.cp_event.window_after_spill``      window_spill_deep
blocks inside the window
the same, while a spill write of   ``cg_model.cp_event.window_spill_open``       window_spill_open
its slot is still open
the first BLAS push spills the     ``cg_model.cp_event.window_blas_entry``       window_spill_blas
older TLAS half out of the window
a spill outside the window ends    ``cg_model.cp_event.window_near_error``       window_spill_tlas
its ray, and an AXI error reached
another ray during its flight
a spill outside the window beside  ``cg_model.cp_event.window_spill_log``        window_spill_limit
another ending of its ray
=================================  ============================================  =================

Resume commands
~~~~~~~~~~~~~~~

``cg_resume`` is sampled at every accepted resume command. ``cp_cmd`` has the
bins ``accept``, ``ignore``, ``finish`` (end) and ``reserved`` (3), and
``cp_stale`` has ``current`` and ``stale``. A stale command is a second
command for one candidate, or the random command sent in the first cycle
after each reset. The cross ``x_cmd_stale`` needs every command both current
and stale. The command after each reset hits the stale bins in most cases,
and tlas_random also sends repeated commands.

Read error beats
~~~~~~~~~~~~~~~~

``cg_read_error.cp_position`` has the bins ``node_beat_0`` to
``node_beat_3`` for an error on each beat of a node line read, and
``fill_beat`` for the single beat of a stack fill. The node beats are hit by
axi_read_error and axi_error_any, the fill beat by stack_fill_error.

Instance flags
~~~~~~~~~~~~~~

The model counts the triangle tests made under each instance flag, and an
instance skipped by its mask.

========================================  ===============================================  ===========
Flag                                      Cover point                                      Case
========================================  ===============================================  ===========
force opaque                              ``cg_model.cp_event.inst_force_opaque``          tlas_random
force non-opaque                          ``cg_model.cp_event.inst_force_non_opaque``      tlas_random
both force flags (force opaque wins)      ``cg_model.cp_event.inst_both_force``            tlas_random
disable culling                           ``cg_model.cp_event.inst_disable_cull``          tlas_random
flip facing                               ``cg_model.cp_event.inst_flip_facing``           tlas_random
instance mask AND ray mask is zero        ``cg_model.cp_event.inst_masked_out``            tlas_random
========================================  ===============================================  ===========

Wide nodes
~~~~~~~~~~

These points are sampled at the final response of a ray whose walk in the
model had the event. ``cg_wide.cp_entered`` has the bins ``count_0`` to
``count_8``, one for each number of children that the box test of a wide
node entered before the skip filters, and needs all nine.

A dequantized plane counts as rounded when its sum rounded toward minus
infinity and toward plus infinity differ, which is when the exact sum is not
an XF number. The model has no ring, so it places a background refill by the
rule of the specification: a TLAS pop that leaves a multiple of eight entries,
16 or more, refills the half it emptied, and a later step whose pushes reach
the first entry of that half claims it. Whether the refill is then still in
flight depends on the unit's timing, and ``c_refill_dropped`` in the stack
counts the drops.

==========================================  ===============================================  ==========================
Event                                       Cover point                                      Case
==========================================  ===============================================  ==========================
a wide node enters each count of children,  ``cg_wide.cp_entered``                           wide_blas_opaque
0 to 8
a tested child with an exponent of -128     ``cg_wide.cp_event.exponent_min``                wide_planes
a tested child with an exponent of 127      ``cg_wide.cp_event.exponent_max``                wide_bad_nodes
valid mask 0x00                             ``cg_wide.cp_event.valid_none``                  wide_bad_nodes
valid mask 0xFF                             ``cg_wide.cp_event.valid_all``                   wide_bad_nodes
NaN origin                                  ``cg_wide.cp_event.origin_nan``                  wide_bad_nodes
infinite origin                             ``cg_wide.cp_event.origin_inf``                  wide_bad_nodes
lo plane moved by the directed rounding     ``cg_wide.cp_event.lo_plane_rounded``            wide_blas_opaque
hi plane moved by the directed rounding     ``cg_wide.cp_event.hi_plane_rounded``            wide_blas_opaque
inverted child (qlo above qhi) entered      ``cg_wide.cp_event.inverted_entered``            wide_inverted
FP32 node that enters a wide child          ``cg_wide.cp_event.fp32_parent``                 wide_mixed_blas
wide node that enters an FP32 child         ``cg_wide.cp_event.wide_parent``                 wide_mixed_blas
wide TLAS root                              ``cg_wide.cp_event.tlas_root``                   wide_tlas_fp32_blas
wide BLAS root                              ``cg_wide.cp_event.blas_root``                   wide_resume_evicted
seven pushes across a half boundary of      ``cg_wide.cp_event.seven_push_cross``            wide_loop_push7_limit1000
the ring
seven pushes that claim the half of a       ``cg_wide.cp_event.seven_push_refill``           wide_deep_stack
TLAS refill
ray request with a wide TLAS root           ``c_ray_wide_root``                              wide_blas_opaque
oriented node, sL and sU of an axis both    ``cg_wide.cp_oriented.slopes_positive``          orient_mixed
above zero
oriented node, sL and sU of an axis both    ``cg_wide.cp_oriented.slopes_negative``          orient_mixed
below zero
oriented node, sL above zero and sU         ``cg_wide.cp_oriented.slopes_opposite``          orient_rotations
below zero on one axis
sL = +0 from its directed sum               ``cg_wide.cp_oriented.slope_pos_zero``           orient_planes
sU = -0 from its directed sum               ``cg_wide.cp_oriented.slope_neg_zero``           orient_planes
child of an oriented node entered           ``cg_wide.cp_oriented.child_entered``            orient_thin
child of an oriented node rejected          ``cg_wide.cp_oriented.child_rejected``           orient_thin
oriented node with valid mask 0x00          ``cg_wide.cp_oriented.no_valid_child``           orient_bad_nodes
==========================================  ===============================================  ==========================

Motion records
~~~~~~~~~~~~~~

The model points are sampled at the final response of a ray whose walk met
the event. The testbench judges a motion record that the walk takes, and
whose mask passes, from its bytes at the ray's time, by the matrix check of
Instance transform. A bad outcome counts only when the model also logs
BAD_MATRIX for that instance. The other points watch the fetch unit's
lookups (``s1``, ``s1_hit``) and miss register allocations (``alloc_valid``,
``free_index``) by name, which gives each read at the AXI port its kind.
A flat netlist has none of them, so the gate-level run does not hit them.

=====================================  ===============================================  ======================
Event                                  Cover point                                      Case
=====================================  ===============================================  ======================
ray retired with BAD_TIME              ``cg_status.cp_status.bad_time``                 bad_time_mix
BAD_TIME read from the error log       ``cg_log.cp_code.bad_time``                      bad_time_mix
motion instance entered (model)        ``cg_motion.cp_event.entered``                   motion_random
finite M0 and M1 that each pass the    ``cg_motion.cp_event.bad_interpolated``          motion_mirror_half
check, bad at the ray's time (model)
finite M0, NaN or infinite element in  ``cg_motion.cp_event.bad_m1``                    motion_bad_m1
M1 (model)
motion record at time -0 (model)       ``cg_motion.cp_event.time_neg_zero``             motion_fp32_tlas
motion record at time 1 (model)        ``cg_motion.cp_event.time_one``                  motion_fp32_tlas
motion record lookup that hits a       ``cg_motion.cp_event.cached``                    motion_line_share
cached line
motion record read open beside a       ``cg_motion.cp_event.meets_half``                motion_line_share
record half read of its line
motion record read open beside a node  ``cg_motion.cp_event.meets_line``                motion_line_share
or triangle line read of its line
error beat on a motion record read     ``cg_motion.cp_event.read_error``                motion_axi_error
=====================================  ===============================================  ======================

The same monitor fails the case when a motion record read is not a
four-beat read of a whole line, or a record half read not a two-beat read.

Bin buffer
~~~~~~~~~~

``cg_bin.cp_event`` is sampled by the testbench at the APB transfers and
resets named below. A register write counts as under traffic when a ray is
in flight at its completion.

==========================================  ===============================================  ===================
Event                                       Cover point                                      Case
==========================================  ===============================================  ===================
STATUS shows 256 entries while              ``cg_bin.cp_event.buffer_full``                  bin_backpressure
``ray_ready`` is low
BIN_CTRL written under traffic              ``cg_bin.cp_event.ctrl_write``                   bin_writes
BIN_SKIP written under traffic              ``cg_bin.cp_event.skip_write``                   bin_writes
MODE OFF written under traffic              ``cg_bin.cp_event.mode_off``                     bin_writes
MODE CELL written under traffic             ``cg_bin.cp_event.mode_cell``                    bin_writes
MODE CELL_OCTANT written under traffic      ``cg_bin.cp_event.mode_cell_octant``             bin_writes
reserved MODE 3 written under traffic       ``cg_bin.cp_event.mode_reserved``                bin_writes
BIN_SKIP 0 written under traffic            ``cg_bin.cp_event.skip_zero``                    bin_writes
BIN_SKIP 15 written under traffic           ``cg_bin.cp_event.skip_max``                     bin_writes
window write refused in the cycle after     ``cg_bin.cp_event.window_refused``               window_after_accept
an acceptance
reset after a STATUS read with rays in      ``cg_bin.cp_event.reset_with_entries``           bin_reset_traffic
the bin buffer
==========================================  ===============================================  ===================

Design cover points
-------------------

These need the design's internal state, so they belong in the RTL modules
beside their assertions, as ``cover property`` statements. They are not in
the testbench.

- A fill read that waits for the write response of its ray's spill (stack
  manager).
- A spill write and a fill read of one ray in flight together (stack manager).
- A spill block outside the window, both as the fault that ends its ray and
  as a log entry when it ends no ray, and a ray ended with WINDOW while its
  earlier spill writes are in flight (stack manager).
- A fill landing for a block that is no longer live in a live ray (stack
  manager). It cannot arise, as explained under Results.
- A same-line miss merged into a miss register in each of its states: before
  its read is issued, while the burst is in flight, and while its line is
  replayed (node fetch).
- The express order of the scheduler full, with a BLAS entry or exit going to
  the age order (scheduler).
- A merge of the oldest age class into the next one, once with a candidate
  in each of the two classes, and once in the cycle of an age pick of the
  merged class (scheduler).

Scheduler unit test
-------------------

The scheduler unit test runs ``xrt_sched`` alone at 4, 16 and 256 slots. Its
reference of the age order numbers every ray's class without wrapping,
moves the class given to new rays on after every epoch of rays that take a
slot, and moves the rays of the reused class into the next one when it does.
Every age pick of the phases that keep ``pick_ready`` high, where the issue
cycle of each pick is known, is checked against that reference with the
classes as they stood in its issue cycle, so a merge between the issue and
the pick at the port hides nothing. No ray of an older class that was ready
before the pick may be passed over, and within a class the pick must be the
slot that the rotation of the interface specification chooses. The wait of
every ray from its push to its pick is checked in picks against the bounds
of the interface specification (section Where requests meet), for express
and age rays alike.

Besides random traffic with and without backpressure, the express order and
the starvation turns, the test has these phases for the age classes:

- Long rays hold most slots across several whole rounds of the classes
  while short rays cycle through the other slots, so the long rays are
  merged again and again and gather in the oldest class. Every wait is
  bounded and every age pick follows the reference.
- The epoch moves on in the cycle of an age pick of the class that it
  reuses. In further runs the merge meets a starvation turn for a merged
  slot, the free of a merged slot and the push of a new ray.
- Three rays hold the oldest, the second-oldest and the current class when
  a new ray turns the wheel, and the age pick issued in the cycle of the
  merge takes, run by run, the oldest class while the second-oldest also has
  a candidate (an express push in the cycle before holds the age pick
  back), the second-oldest class while a ray of the oldest class has just
  become ready, the current class, and the second-oldest class while the
  oldest class has no ready ray. Each run is repeated with the merge moved
  across the picks and the starvation period, and the phase fails unless
  the reference sees each of the four picks.

The module's own assertions run in every phase:

- no slot is issued while it is not ready (``no_issue_unready``)
- the live count of each class equals the number of slots that hold the
  class (``live_matches_class``)
- the class given to new rays holds exactly its first ray after the epoch
  moves on (``new_class_empty``)
- each candidate register names a ready slot of its own class
  (``cand_in_class``), and no two registers name the same slot

The testbench also asserts the invariants of the scheduler's merge proofs
(see Proofs, section Scheduler), with its slot model and reference epochs
in place of the proof's shadow:

- the epoch, the class of every live slot and the live count of every class
  follow the reference epochs (``a_proof_classes``)
- a queued slot is held in one place at most, among the ready set, the
  express FIFO, the express order, the RAM read, the spare and the output
  register, and a slot held there is queued (``a_proof_places``)
- the pointers of both express FIFOs agree with their counts
  (``a_proof_fifos``)
- a slot ready for two cycles has a candidate in its class, unless a
  starvation turn claims it (``a_proof_candidates``)

The test must hit the three merge cover points below.

Bin buffer unit test
--------------------

The bin buffer unit test (``make test-bin``) runs ``xrt_bin`` alone in four
builds: the default configuration (256 entries, 64 bins, 32 rays an epoch),
the small configuration at 8 and at 4 bins (16 entries, 4 rays an epoch),
and the proof size of 4 entries and 4 bins. Every run starts from random
register contents. The testbench plays the caller: it offers a ray only
while fewer rays are claimed than the buffer has entries, and it drives
``slot_ready`` itself.

Its reference is a cycle model of the release rule of the interface
specification (section Ray binning) with its own key. For every cycle it
predicts whether a release is claimed, and which ray leaves on ``out_entry``
two cycles later, or one cycle later after a bypass. Rays are told apart by
their tags. Every claim, every ``out_valid`` and every released entry is
compared with the model, and a ledger of the tags checks from the ports alone
that no ray leaves twice and that every ray leaves before the buffer drains.
``perf_written`` must pulse once for every ray written into the buffer and
never for a bypassed one, and ``perf_turn`` once for every turn, each in the
cycle of its event or the next one. On every turn start the model checks the
bound in turns. A bin that holds a ray is passed over at most
BIN_SKIP + BINS - 1 times, and a ray that is p-th in its bin when written
leaves within p turns of its bin and p x (BIN_SKIP + BINS) turns in all,
with BIN_SKIP the largest value written over that time. The model's key is checked against
hand-computed cells before the run.

Each phase starts from reset and ends by draining the buffer:

==========================  ===========================================================
Phase                       Content
==========================  ===========================================================
key                         one ray in every bin, then rays with corner origins (+0, -0,
                            subnormals, the largest finite value, values just below 0
                            and below a multiple of the cell, exact multiples, every
                            residue) and direction signs including -0, released round
                            robin so that the order shows each ray's bin, for every
                            MODE (3 included) at CELL_EXP -128, -127, -1, 0, 1, 2, 126,
                            127 and six random values
fifo order                  rays of three bins interleaved, slots free 35% of cycles
turn end                    a turn that empties its bin, and turns that end at the
                            epoch boundary with one to three bypassed rays in the count
fullest first               uneven bin counts with ties, BIN_SKIP 15
skip override               one large bin and single rays in other bins, BIN_SKIP 1 to
                            3, with more rays for the large bin while they drain
skip 0 and 15               round robin, and bins passed over 15 times
append in last release      a ray written into the turn's bin in the cycle of the
                            release of its last ray
consecutive releases        single-ray bins with a ray offered to the turn's bin in
                            every cycle, so releases run back to back
register writes             MODE, CELL_EXP and BIN_SKIP written in 5% of cycles, also
                            during turns
full buffer                 every entry held while the caller waits to offer
empty buffer                bypass with a free slot, a write with none, and the bypass
                            refused in the cycle after a buffered claim
bound in turns              one large bin kept full against single rays in other bins,
                            BIN_SKIP 15 and 7, slots always free or two slots in all
slot patterns               slots always free, free 40% of cycles, long stretches
                            without a slot, one slot at a time, four slots
reset under traffic         reset while a turn runs and rays are held, then a ray and a
                            free slot in the first cycle after reset
random                      40 phases (12 at the default size) of random registers,
                            origins, offer rates, slot patterns and resets
==========================  ===========================================================

Each directed phase must reach the events it is written for, which the model
counts (a bypass refused after a claim, a turn end at the epoch boundary
with a bypassed ray in the count, an override that passes the fullest bin,
a full buffer and so on), and fails otherwise. The proof size and the
default size also run in the four-state simulator, where the buffer RAM
starts unknown, so a read of a word that was never written shows on the
output. The test also runs the proof harness (see Proofs, section Bin
buffer) on random stimulus there, where its properties are concurrent
assertions.

Coverage
--------

``make coverage`` runs every test of ``make test`` with the simulator's line
and branch coverage and the cover points compiled in, merges the coverage
data of the unit and top-level runs, and checks it against three goals:

- At least 90% of the line points and 90% of the branch points of ``rtl/``
  are reached. The files in ``rtl/macros/`` are left out because they are
  simulation models of PDK macros.
- Every cover point named in this plan is hit. A covergroup or coverpoint
  name needs every one of its bins.
- Every exclusion names an existing point that was never reached.

The simulator places a point on every block of statements and on every arm
of an ``if``, ``case`` or conditional operator, and classes each as a line
or a branch point. Each point is one place in the source, summed over every
instance and every run. Note that the simulator gives no points to
functions declared in a package, so the functions of ``xrt_pkg``,
``xrt_fp_pkg`` and ``xrt_trav_pkg`` are not measured here. Of these, only
``xrt_fp_pkg`` has a unit test of its own.

A missed goal or an unhit cover point fails the run unless the known-issues
list names it as ``target:line_coverage``, ``target:branch_coverage`` or
``cover:NAME``. The run then prints it as a known issue. Every point not
reached is listed in ``build/cov/missed.txt`` with its kind and source lines.

Design cover points in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The design's own cover properties sit at the end of their modules. Each is
counted in every run that contains its module, unit and top level alike.

==================================  ================  ==============================================
Cover point                         Module            Event
==================================  ================  ==============================================
``c_merge_waiting_ar``              xrt_fetch_mshr    same-line miss merged before its read issues
``c_merge_read_outstanding``        xrt_fetch_mshr    merged while the burst is in flight
``c_merge_beats_arrived``           xrt_fetch_mshr    merged after the beats arrived
``c_merge_queued``                  xrt_fetch_mshr    merged while the line waits to be replayed
``c_merge_walk_starting``           xrt_fetch_mshr    merged as the replay walk starts
``c_record_merge``                  xrt_fetch_mshr    instance record miss merged
``c_error_beat_0``                  xrt_fetch_mshr    node line read error on beat 0
``c_error_beat_1``                  xrt_fetch_mshr    node line read error on beat 1
``c_error_beat_2``                  xrt_fetch_mshr    node line read error on beat 2
``c_error_beat_3``                  xrt_fetch_mshr    node line read error on beat 3
``c_record_error_beat_0``           xrt_fetch_mshr    record read error on beat 0
``c_record_error_beat_1``           xrt_fetch_mshr    record read error on beat 1
``c_merge_held_at_first_delivery``  xrt_fetch         same-line lookup held at the first delivery
``c_miss_beside_urgent``            xrt_fetch         miss goes to the append stage beside an urgent
                                                      delivery
``c_record_hold``                   xrt_fetch         record delivery held by the line buffer
``c_record_hit``                    xrt_fetch         instance record hit in the cache
``c_record_second_delivery``        xrt_fetch_replay  second delivery of one record line
``c_record_append_at_last``         xrt_fetch_replay  record waiter appended at the last replay
``c_express_order_full``            xrt_sched         express order full, entries go to the age
                                                      order
``c_turn_over_express``             xrt_sched         starvation turn while express entries wait
``c_age_merge``                     xrt_sched         the epoch moves on to a class that still holds
                                                      rays, which join the next class
``c_age_merge_two_candidates``      xrt_sched         merge with a candidate in each of the two
                                                      classes
``c_age_merge_pick``                xrt_sched         merge in the cycle of an age pick of the merged
                                                      class
``c_age_merge_no_push``             xrt_sched         merge in a cycle without a first push
``c_epoch_no_push``                 xrt_sched         the epoch moves on with a ray that makes no
                                                      push
``c_bin_epoch_end``                 xrt_bin           turn ends at the epoch boundary with rays left
                                                      in its bin
``c_bin_empty_end``                 xrt_bin           turn ends at an empty bin before the boundary
``c_bin_skip_override``             xrt_bin           skip override names another bin than the
                                                      fullest
``c_bin_full``                      xrt_bin           every buffer entry holds a ray
``c_bin_bypass``                    xrt_bin           ray released at once from an empty buffer
``c_bin_mode_mid_turn``             xrt_bin           MODE changes while a turn is in progress
``c_fill_waits_for_b``              xrt_stack_slots   fill waits for its spill's write response
``c_spill_during_fill``             xrt_stack         spill and fill of one ray in flight together
``c_refill_dropped``                xrt_stack         background refill dropped at its landing
``c_fill_dead_block``               xrt_stack         undropped landing of a live ray for a block
                                                      that is not live (never hit, see Results)
``c_spill_outside``                 xrt_stack         spill block outside the window, recorded as
                                                      the ray's WINDOW fault
``c_spill_outside_logged``          xrt_stack         spill block outside the window logged, its ray
                                                      ended or already faulted
``c_window_end_spill_open``         xrt_stack_slots   ray ended with WINDOW while its spill writes
                                                      are in flight
==================================  ================  ==============================================

The stack unit test hits the three window points. No top-level case hits
them yet, because the scene generator places the spill area inside the
window.

Results
~~~~~~~

The check of ``make coverage`` gave these figures over the instrumented
runs of every unit test and every top-level case of ``make test``, all of
which passed, on the release 1.1 RTL in a run of ``.ci/run`` on a clean
clone.

=============  ====================  ====
Measure        Reached               Goal
=============  ====================  ====
line points    97.4% (742 of 762)    90%
branch points  99.3% (959 of 966)    90%
cover points   80 of 81              all
=============  ====================  ====

The cover point not hit is ``c_fill_dead_block``, listed as a known issue
with the reason below.

Every file of ``rtl/`` reaches 100% of both kinds except the following.

==================  ==============  ==============
File                Line points     Branch points
==================  ==============  ==============
xrt_ctrl.sv         49 of 53        57 of 58
xrt_intake.sv       36 of 42        33 of 34
xrt_sched.sv        26 of 26        63 of 64
xrt_stack.sv        48 of 48        87 of 90
xrt_stack_slots.sv  24 of 25        36 of 36
xrt_tri_tester.sv   16 of 19        4 of 4
xrt_xform.sv        23 of 29        17 of 18
==================  ==============  ==============

Most of the points not reached are arms that end in ``return`` inside a
function (``is_mapped`` and ``is_idle_only`` in ``xrt_ctrl``,
``major_axis`` and the component pickers of ``xrt_intake`` and
``xrt_xform``, ``pick_axis`` of ``xrt_tri_tester``, ``block_live`` of
``xrt_stack``). The simulator does not count an arm that ends in
``return``, even when it runs, so these show as missed. They are not
excluded, because they are reachable. Written with a result variable
instead of ``return``, they would be counted.

The others are:

- ``xrt_sched.sv:536``, the saturation of the gap counter of an assertion
  at seven. The assertion beside it fails at four, so a passing run never
  gets there. It stays in the figures because the exclusion list works by
  line, and the counting arm on the same line is reached.
- The arm of the fill landing that skips the install because the block is
  not live (``c_fill_dead_block``). No input is known to reach it. A live
  ray can only leave a block by popping its entries, and while the block is
  being filled none of them is on chip, so the first such pop parks until
  the landing. A BLAS entry or exit never takes the TLAS depth below a TLAS
  block, a push that claims the refill's half drops the landing, and a
  landing for an ended ray is only logged. A slot takes a new ray only once
  its fill has landed, which the assertion ``start_in_free_slot`` checks.
  The stack unit test drives each neighbour of this case (the pop down to a
  refill in flight, the claim of its half before and after the read is
  issued, a read error on it, the ray ending meanwhile). Top-level traffic
  is made of the same operations, so no case is planned for it.
- The WINDOW fault of a fill outside the window in ``xrt_stack_slots``. A
  fill reads only a block that its ray has written, a write outside the
  window is never issued, and the window and spill base change only while
  the unit is idle, so the assertion ``no_fill_outside`` holds and the arm
  is never taken. Its line also holds a reached arm, so it is not excluded.
- The block tracking beside the assertions of ``xrt_stack`` has a final
  ``else`` that is never taken, because it is evaluated only for a block
  that a spill, a B response or a dropped spill names.

Exclusions
~~~~~~~~~~

The exclusion list holds one line of ``rtl/`` per entry with the reason it
cannot be reached.

====================  ====================================================
Line                  Reason
====================  ====================================================
``xrt_fp_rcp.sv:99``  default arm of the seed table, whose case lists all
                      64 values of the index
====================  ====================================================

The default arm of traversal control's action case is no longer excluded,
because the instrumented runs of release 1.1 reach it. We have not traced
which cycles do.

Mutants
-------

``make mutants`` applies each row of the mutant table to a copy of the tree
and runs the row's test there, which must then fail. A row whose line can no
longer be found in its file is not a kill, so such a row leaves the table,
and its reason is kept here. New draws take ids after the highest one, so an
id is never used twice.

=====  ==============================================================
Row    Reason it left the table
=====  ==============================================================
m08    Its line, the acceptance condition of intake, is gone. Intake
       now accepts while a bin buffer entry is unclaimed, and a slot is
       claimed when the buffer releases the ray.
m57    Its file, the directed XF adder, is gone. ``xrt_xf_add`` takes
       the rounding as a parameter, and the rotation front end's
       directed sums and the directed-add test instantiate it.
=====  ==============================================================
