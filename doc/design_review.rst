Design review
=============

The architecture was reviewed before any RTL was written, by readers who had
no part in it and worked from the requirements and the plan alone. They
worked concrete cases through the plan and kept only faults they could show.
A second reading of the plan added further cases, and the last rows are
faults that measurements and proofs found in the RTL. Each row gives the
failing case, its severity, the fix, and the test or run that covers it. A
row covered by a one-off run says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A ray hits set 12 way 2 at S1 while the first delivery of another line
       installs into set 12 way 2 at S2, and reads the new line's bytes as its
       node.
     - high
     - S1 compares its set and way with the S2 install every cycle, stalled
       or not, and a hit on the victim way is a miss.
     - fetch unit test ``victim_hit``; protocol model ``xrt_fetch_pipe``
   * - A miss register with one waiter makes its last delivery at S2 while a
       lookup at S1 matches it in the CAM and is appended. The register is
       freed and the appended ray is never delivered.
     - high
     - A register stops matching in the CAM from its first delivery, and a
       lookup of the line being installed is a hit on the new way.
     - fetch unit tests ``install_line``, ``append_last``, ``error_same_line``; protocol model ``xrt_fetch_pipe``
   * - BLAS exit waits for a ring read, the express FIFO and the starvation
       slot, 5 to 7 cycles against a target of 4.
     - medium
     - The exit is decided in traversal control's second stage from depth,
       boundary and a continuation register, and an express ray with none
       ahead of it is picked in the next cycle.
     - top-level case ``latency`` (exit at most 4 cycles, measured 3); loaded maximum reported by ``make bench``
   * - A ray enters a BLAS at depth 8, the BLAS spills the TLAS block, and the
       exit needs a 400-cycle fill.
     - high
     - At BLAS entry the top TLAS entry moves into the continuation register,
       and a TLAS pop that empties a half starts a background refill.
     - stack unit test (protocol-model cases); top-level case ``deep_stack``; protocol model ``xrt_stack``
   * - An instance line queued behind a replay with 12 waiters reaches the
       transform about 70 cycles after its last beat.
     - medium
     - Miss registers with an instance waiter go to the head of the replay
       queue, and transform results go first into traversal control. Their
       deliveries steal a pick as described in the row on instance records
       read as their half.
     - fetch unit tests ``inst_jump``, ``inst_start``; top-level case ``latency`` (at most 40 cycles)
   * - Slot 5 ends after "end", a new ray takes slot 5 and sends a candidate,
       and a duplicate "end" for the old ray commits the new ray's candidate.
     - high
     - The handle carries a 4-bit sequence number per slot, the ray waits
       from the cycle the shader accepts the candidate, and a mismatch is
       BAD_RESUME.
     - return unit test (stale and early resumes); top-level cases ``resume_evicted``, ``reset_traffic``
   * - An error on beat 0 of ID 7 frees register 7, which is reused, and beats
       1 to 3 of the old burst fill the new line.
     - high
     - An error beat only marks the register, which completes at RLAST before
       its waiters end.
     - fetch unit tests ``errors``, ``error_same_line``; top-level cases ``axi_read_error``, ``axi_error_any``
   * - One missed ray among rays that all hit never finds an empty S2 slot.
     - high
     - A replay takes the first empty S2 slot or steals a pick after four
       cycles.
     - fetch unit test ``steal``
   * - A ray that skips procedural primitives enters an instance whose BLAS
       root is a procedural leaf and gets a procedural hit.
     - high
     - The skip filters apply wherever the next reference is taken, roots
       included.
     - traversal unit test (filtered and procedural BLAS roots); every top-level case starts with a ray whose TLAS root is procedural
   * - d = (2^-140, 1, 1): 1/dx overflows in FP32 and the box is rejected,
       where a float64 slab test enters it.
     - high
     - The slab datapath works in an extended format with a 10-bit exponent,
       so nothing overflows or underflows.
     - box unit test (directed extreme directions and the float64 property on every random node); the reference model repeats every box test in float64
   * - About 850 lines of TLAS nodes and records against a 256-line cache: with
       unshared BLASes the hit rate falls well under the 68.75% that 0.8
       visits a cycle needs.
     - high
     - The benchmark scene and ray set are documented, and the reference
       model's traces through a cache model give the hit rate.
     - ``make bench``: cache model hit rate 71.6% on the benchmark traces
   * - An epoch counter that waits for a held epoch caps occupancy when one
       ray lives long.
     - high
     - New rays keep the current epoch while the next is held, so intake never
       waits on epochs.
     - scheduler unit test, epoch phase with a long-lived ray
   * - The starvation slot, other express entries and replay steals add
       cycles to the instance and exit paths under load.
     - high
     - Express rays picked ahead of the age order in the order they were
       made ready, replay priority for instance waiters and transform
       results first. The latency targets are pipeline latencies, and the
       loaded maximum is reported.
     - ``make bench`` reports the loaded maxima of both latencies
   * - An address adder at S1 followed by a 128-entry CAM and the waiter
       append came to about 2.8 ns.
     - medium
     - Tags and CAM use window-relative line numbers formed by traversal
       control, and the append moves to S2.
     - ``make synth SYNTH_TOP=xrt_fetch``: S1 has no adder. The unit's own figure (2.604 ns met by the synthesis estimate) is from its RTL without the replay prefetch
   * - Credits held over the pipe latency need about 42 triangle and 31
       transform entries, over the flop limit.
     - medium
     - The triangle result FIFO is in 1R1W RAM, and the transform writes the
       object record directly and sends a short result.
     - the triangle result FIFO is built on the 1R1W RAM wrapper; a benchmark run with counters added to a copy of the testbench saw no fetch stall for credits
   * - Depth 8 with entries 0 to 7 spilled and their refill in flight: the ray
       enters a BLAS, the first BLAS push lands in the half being refilled,
       and TLAS entries 0 to 6 are later lost.
     - high
     - The BLAS stack starts at the next half boundary, in the half that does
       not hold the TLAS top.
     - stack unit test (BLAS next to the TLAS top); protocol model ``xrt_stack``
   * - Nine TLAS entries, an instance whose BLAS pushes nine entries and
       spills the TLAS block: the exit later waits about 350 cycles for a
       refill.
     - high
     - A BLAS uses only its own half and spills and reuses it, so it never
       spills the TLAS top, and a TLAS pop that empties a half starts the
       refill.
     - stack unit test (exit waiting on a held continuation); top-level case ``deep_stack``
   * - A background refill of slot 5 returns an error while slot 5 waits on
       a miss register. Ending the ray at once frees the slot, and the replay
       later hands a node to the slot's next owner.
     - high
     - A refill error is recorded and ends the ray at its next step. An error
       on a dropped refill is only logged.
     - stack unit test (refill error recorded, ended at the next step); protocol model ``xrt_stack``
   * - Rows (1, 3, 0), (5, 15, 0), (0, 0, 1 - 2^-24): exactly singular, but
       the FP32 determinant is 2^-20, so the instance is accepted.
     - high
     - The matrix is singular unless its determinant exceeds 2^-20 times the
       sum of the magnitudes of its terms, which bounds the rounding error.
     - instance transform unit test, the exactly singular matrix comes out bad
   * - Direction (0, 0, 2^-130): the FP32 reciprocal overflows, the shear
       constants become NaN, and the ray passes through every triangle.
     - high
     - The shear constants come from the extended reciprocal, and Sz, the
       scaled z values, T and 1/det stay in the extended format until t, u
       and v are rounded.
     - triangle unit test, direction (0, 0, 2^-130) hits at t = 2^120; intake unit test of the shear constants
   * - The only ready age ray's request waits in the scheduler's spare
       register while an express push takes the bypass every cycle. With no
       age ray ready, no starvation turn is claimed and nothing moves the
       spare to the output, so the ray waits as long as the express run lasts
       (276 picks at 16 slots, past the age bound).
     - medium
     - A front or bypass request may pass the read in the spare register
       once, and then waits a cycle while the read goes out.
     - scheduler unit test, phase with an age read in the spare under a run
       of express pushes (``spare pass``)
   * - The express order's pick rule read as "every 16th pick is a
       starvation turn to the first ready ray after the pointer": a front
       request picked direct passes the turn's read, and a turn with no ready
       age ray or a just-issued candidate picks an express ray.
     - low
     - The specification states the order of express rays and the two pick
       bounds, and the issue rule stays in the scheduler.
     - scheduler unit test, push-order and pick-bound assertions
   * - In a corrupted scene line L is reached as a node line and as an
       instance record. A record register for (L, half 0) is pending when a
       node walk installs L, and a record lookup of (L, half 0) at S1 then
       hits the installing line and matches the record register. The data is
       right (the tags win), but the check that a line is in one place fails.
     - low
     - The check covers whole-line lookups only, and the specification says
       that a record lookup of a cached line is served from the cache even
       while a read of that half is outstanding.
     - fetch unit test ``record_merge`` (both halves and the whole line of one
       line at once); protocol model ``xrt_fetch_pipe_records``
   * - Instance records are read as their half and never cached, so every
       record lookup misses. Each delivery of a record walk stole a pick at
       once and held S1, and the benchmark came to 0.783 visits per cycle.
     - high
     - A walk with an instance waiter still starts first, but its deliveries
       take the first S2 slot that a miss leaves empty and steal a pick only
       after four cycles, like any other walk. With S1 idle the record
       latency is unchanged. With a hit at S1 in every cycle the first
       delivery waits up to four cycles more, and each later waiter of the
       record comes up to five cycles after the one before it.
     - top-level case ``latency`` (at most 40 cycles, measured 35);
       ``make bench`` (0.826 visits per cycle, loaded instance latency
       median 41 cycles against 38 with deliveries that steal at once); fetch unit test ``urgent_miss``
       (hits hold the picks, so record deliveries wait until they steal)
   * - A ray pops the entry that empties a half, which asks for the refill of
       a block it spilled earlier, and the write response of that block
       comes back with an error one or two cycles later. The fault is
       recorded, but the fill is still made ready and a read is issued for
       the block whose write failed. The landing is discarded, so no entry is
       wrong, but the read is wasted.
     - low
     - The slot control makes a fill ready only while the slot has no fault.
     - stack proof ``order``; stack unit test, write error around the pop
       that asks for the refill (offsets -2 to +2 cycles)
   * - A stale resume waits at the return unit's check stage while a final
       error response takes the error-log port. Malformed rays retiring every
       cycle hold it, and every good resume behind it, for as long as the
       stream lasts (214 cycles in the return unit test).
     - medium
     - After the first refusal the response register loads nothing for a
       cycle, so a dropped resume waits at most two cycles. The
       specification states the log deadline.
     - return proofs (every task checks the two-cycle wait, ``progress``
       admits retired rays); return unit test, stale resume under a stream
       of error responses
   * - A node whose entered children point back at an ancestor pushes on
       every trip, so at the default visit limit of 4,096 a loop that pushes
       three entries a trip overflows 256 entries after about 172 visits and
       ends with STACK_OVERFLOW, where the requirements ask for the visit
       limit. A wide node whose child 0 points back at its parent pushes
       seven a trip and overflows at visit 74.
     - medium
     - A node's pushes are made farthest child first, and those that would
       take the stack past 256 entries are dropped and mark the ray. The
       walk goes on unchanged, and a marked ray that would end with HIT or
       MISS ends with STACK_OVERFLOW instead. Every other ending, the visit
       limit included, keeps its code.
     - top-level cases ``loop_push1_limit1000``, ``loop_push1_limit4096``,
       ``loop_push3_limit1000``, ``loop_push3_limit4096`` (every ray ends
       with VISIT_LIMIT), ``deep_overflow``, ``deep_overflow_blas`` and
       ``ancestor_loop``, and for wide nodes ``wide_loop_push7_limit1000``,
       ``wide_loop_push7_limit4096``, ``wide_deep_overflow`` and
       ``wide_deep_overflow_blas``

Quantized eight-wide nodes
--------------------------

The plan of the quantized eight-wide node format was reviewed the same way
before its RTL, by a reader who had no part in it. Its loop finding is the
release 1.0 rule of the last row above. The other findings follow with the
runs that cover them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Quantization removes mostly visits that hit, in the upper TLAS
       levels, while the record and leaf misses stay. With 20 visits and 6
       misses a ray there are 0.30 misses a visit and the bus allows 0.83
       visits a cycle, but with 16 visits and the same misses there are
       0.375 and it allows 0.67, so the quantized build cannot meet 0.8
       visits a cycle.
     - medium
     - The target of 0.8 visits a cycle stays on the FP32 benchmark as
       defined. The quantized build must give at least the FP32 build's
       rays per 1,000 cycles, and the cache model runs on its traces before
       the RTL.
     - ``make bench`` ran the cache model on the quantized build's traces
       before the RTL (23.6 against 18.0 rays per 1,000 cycles), and
       ``make test`` runs the benchmark in both formats (cases ``bench`` and
       ``bench_wide``) with the target ``wide_rays_per_kcycle``. The figures
       are in the performance notes.
   * - With seven pushes a ring entry of the stack chooses among eight
       sources instead of four, one more mux level on the event stage that
       is already the worst path of the top, and the stack protocol model
       takes only three pushes.
     - medium
     - Traversal control registers a 16-entry write vector and mask aligned
       to the ring, so the event stage keeps a two-way choice per entry. The
       stack model takes pushes of up to seven before the stack RTL changes.
     - ``make model`` ran the seven-push stack model (``xrt_stack_wide``)
       before the stack RTL changed, with no counterexample. ``make synth``
       on the whole top gives the event stage (``p1_is_op`` to
       ``u_slots.outcome``) -298.1 ps in the netlist before repair, against
       -765.1 ps in release 1.0, and meets 2.604 ns by the layout estimate.
   * - The box pipeline needs 48 dequantization adders beside 48 subtracts
       and 48 multipliers, about 2.5 times the area and about four more
       stages, and its result FIFO of about 8 kbit is past the flop limit
       and missing from the RAM plan.
     - low
     - The budget is 2.5 times the area and four more stages. The result
       FIFO goes into a 1R1W RAM, and its depth and the credits follow the
       synthesized latency.
     - ``make synth SYNTH_TOP=xrt_box`` met the clock with 9 ps by the
       estimate at 209,553 cells (2.3 times release 1.0), the latency grew
       from 13 to 16 cycles, and the result FIFO of 36 entries sits in
       register file tiles of traversal control. ``make pnr-unit
       PNR_UNIT=xrt_box`` routes and meets at both corners (layout notes).
   * - An FP32 node of release 1.0 at line 0x2800_0000 (80 GB) decodes as
       a wide node at line 0x0800_0000 (16 GB), an in-window read of an
       unrelated line.
     - low
     - The interface specification states the format change, and VERSION
       reads 0x00010001. No check is added, because a window can span more
       than 64 GB and triangle leaves already reach only 32 GB.
     - the documented encoding (interface specification, section Format
       change from release 1.0); no test

Motion-blurred instances
------------------------

The plan of motion-blurred instances was reviewed the same way before its
RTL, by a reader who had no part in it. Three faults were found. The first
two changed the plan and the third needs no change, and each has its run.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The object-from-world matrix is interpolated, so an object point
       moves through world space as M(t)^-1 applied to it, not as a blend
       of its two end positions. With M0 = I and M1 a turn of 90 degrees
       about z, object point (1, 0, 0) is at world (1, 0, 0) and
       (0, -1, 0) at the ends, so a box built from the end poses has x in
       [0, 1], but at time 0.25 the point is at world (1.2, -0.4, 0). A
       ray at time 0.25 aimed there is rejected by the TLAS box while the
       brute-force check hits it. Near the singular time of the mirror pair
       diag(1, 1, 1) to diag(-1, 1, 1) the instance reaches about 3.4e7.
     - high
     - The interface specification states the bounding rule of a well
       formed scene (section Well-formed scenes): the parent box contains
       M(t)^-1 of the BLAS root box for every time in [0, 1] and is
       unbounded where M(t) is singular. The scene generator bounds each
       motion instance in float64 over subintervals, rounded outward.
     - ``make ref-test``: the hand-built turn and mirror scenes of the model
       self-test (walk and brute force agree at time 0.25 outside the
       end-pose box, and an end-pose box makes the check fail), and the
       brute-force check of every motion case. ``make test``: cases
       ``motion_turn``, ``motion_mirror`` and ``motion_mirror_half``,
       bit-exact against the model.
   * - The 36 cycles from an instance record to the first BLAS lookup are a
       single-ray figure. A starvation pick in the express ray's cycle adds
       one, and the interpolation adds about six, so 42 to 43 against the
       target of 40.
     - medium
     - The target holds in the worst uncontended case, starvation pick
       included, for both record kinds. The transform wins back four
       cycles: a two-stage FP32 add in the interpolation, the reciprocal of
       the major axis picked in front of the shear multiplier, and a result
       that leaves the transform from logic one cycle ahead of the object
       record write.
     - ``make test``: cases ``latency`` and ``motion_latency`` (static and
       motion records, and samples with a starvation pick in the express
       ray's cycle); ``make synth`` for the timing of the cut stages.
   * - The fill buffer's column RAMs have one port. Beat 3 of register 9
       arrives while the replay of register 40 reads its row, and both want
       the same column.
     - low
     - None. The fetch unit gives the beat the column and reads the row
       column by column in cycles without a beat for that column, so no
       beat is lost. The replay can lose a cycle under load, which the
       loaded latency figures include.
     - fetch unit test ``motion_collision`` (the beat is kept and the
       replay is at most one cycle late, and the collision is checked to
       happen); case ``motion_latency``, whose four-beat records make the
       collision likelier.

Oriented boxes for thin geometry
--------------------------------

The plan of oriented boxes for thin geometry, with the scheduler's merge of
age classes that fixes the benchmark's drain, was reviewed the same way
before its RTL, by a reader who had no part in it. Three faults were found
and none in the arithmetic of oriented nodes. Each changed the plan. The
last two rows come from a measurement of release 1.2 and from the box unit
test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Long rays hold 200 slots while short rays cycle through the other 56
       and end after about 50 cycles. The wheel turns every 32 short rays,
       and each merge moves the long rays on, until all 200 share the oldest
       class. With the lowest ready slot picked first inside a class and
       more demand from that class than the picks it gets, the highest slots
       are served only by starvation turns (up to 4,096 picks).
     - medium
     - Within a class a rotating pointer picks round-robin. The epoch counts
       only rays that take a slot, so intake-bad rays never turn the wheel.
     - scheduler unit test, long-ray phase (waits bounded, class order
       against the testbench's age reference); proofs ``sched order`` and
       ``order_epoch1``; ``make test``: case ``bench`` with its wait
       distribution
   * - Epoch 7, slot 40 is the ready candidate of class 0 (the oldest) and
       slot 3 that of class 1. The 32nd allocation turns the wheel and
       rewrites slot 40 to class 1 at the same edge, while class 0's
       register still names slot 40. Slot 40 can then issue twice, the
       second time while not ready, or class 0's stale candidate is taken
       as the newest ray.
     - low
     - A registered candidate of the reused class moves with its slot into
       the second-oldest class's register in the merge cycle, with its
       pointer.
     - scheduler unit test, merge phase (merge in the cycle of an age pick
       of the merged class, a starvation turn, a free of a merged slot and a
       push); assertions ``no_issue_unready`` and ``cand_in_class``; proofs
       ``sched order`` and ``order_epoch1``; cover task ``cover_slots4``
       and cover points ``c_age_merge``, ``c_age_merge_two_candidates``,
       ``c_age_merge_pick``
   * - At three stages a multiply or add and up to ten a reciprocal, the
       slope reciprocals are ready about 15 cycles after today's slab
       multiply would start, the six-candidate extremes add a compare level,
       and the planes, ready at cycle 3, must wait too. The plan's 12 stages
       and its area had no room for that or for the delay line.
     - low
     - The pipe grows from 16 to 32 stages. The line waits in a 16-stage
       delay line of flops and is dequantized just ahead of the subtract,
       the axis-aligned operands wait alike, and the result FIFO and the
       credits grow from 36 to 52 entries.
     - ``make synth`` of the box and of the whole top; ``make test``: case
       ``bench`` at 0.8 visits a cycle or more with the longer pipe; box
       unit test (latency checked against BOX_LAT)
   * - In the benchmark's drain the age epoch stays held by a few old rays
       and up to 180 new rays share the newest class, whose ties go to the
       lowest ready slot, so a late ray in a high slot waits about 1,600
       cycles a pick (release 1.2, 0.820 visits a cycle against 0.855).
     - medium
     - The merge of the reused class and the round-robin pointer above.
     - ``make test``: case ``bench`` (visits a cycle and the wait from ready
       to pick before and after, release notes of release 1.3)
   * - A rotation of 45 degrees about z and a direction whose rotated
       component is exactly zero in exact arithmetic but not after rounding.
       A single reciprocal of the rounded component gives a finite exit from
       a thin slab far along the ray, while the exact ray stays in it.
     - high
     - Two slopes, the rounded component plus and minus its error bound
       rounded outward, so such an axis has two entries and no exit.
     - box unit test, directed oriented cases (exact zero after rotation,
       a nonzero rounding of a zero component, thin slabs far along the
       ray, zero slopes of each sign) and the float64 check on every
       oriented child; ``make ref-test``: the model's directed checks

Ray coherence binning
---------------------

The plan of ray coherence binning was reviewed the same way before its RTL,
by a reader who had no part in it, over the new section and where it meets
the scheduler, intake and control. Seven faults were found, and each changed
the plan. The same reading found no fault in the buffer's area in twelve
register-file tiles, the release loop and the 64-way maximum at 384 MHz, the
malformed mix, back-pressure with a full buffer, reset with rays buffered,
mode writes under traffic, and the age-class merge. The last two rows come
from a reading of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A bounce warp's 32 rays start on one patch and walk the same lower
       TLAS path, record and BLAS path. A cosine hemisphere covers four to
       seven octants, so a key by direction octant cuts the warp into
       pieces of five to eight rays released a round of bins apart, and
       each piece reads the patch's path again after its lines have left
       the cache.
     - high
     - The key is the origin's cell (the two low bits of each axis's cell
       index, 64 bins). The octant is an option with one cell bit, and the
       study runs every mode including off.
     - ``make bin-study`` (test plan, Binning study); ``make test``: cases
       ``bench_bounce`` and ``bench_bounce_off``
   * - A turn of up to 32 rays starts on an epoch boundary and ends early at
       an empty bin after 20 rays. The next turn's first 12 rays join the
       same age class and its other 20 the next, so every class after it
       mixes two bins served an epoch apart.
     - medium
     - A turn also ends where the count of released rays reaches a multiple
       of the epoch size, so it fills at most one age class.
     - bin unit test, turn-end phases (empty bin, epoch boundary, a
       bypassed ray in the count); cover points ``c_bin_epoch_end`` and
       ``c_bin_empty_end``
   * - With 256 slots busy and 256 rays buffered, the mean wait in the
       buffer equals the mean ray lifetime, so a 4,096-cycle wait limit is
       passed by nearly every head and fullest-first never acts. A 15-bit
       head stamp wraps below a long ray's lifetime, and nothing held the
       stamp of the next head.
     - medium
     - No stamps. Each bin counts the turns it is passed over, and a bin
       at BIN_SKIP goes first.
     - bin unit test, skip phase (one large bin and many single-ray bins)
       and the bound checked at every turn start; cover point
       ``c_bin_skip_override``; proof ``bin bound``
   * - A turn quota register of zero ends every turn at once. No ray is
       released, the slots drain, the buffer stays full and accepted rays
       never get a response.
     - medium
     - No quota register. A turn ends at an empty bin or the epoch
       boundary, and BIN_SKIP = 0 means round robin over non-empty bins.
     - bin unit test with BIN_SKIP 0 and 15; ``make test``: case
       ``bin_writes``
   * - The choice is pipelined. Bins 2 and 5 hold one ray each and three
       slots free at once. The choice for the third cycle still counts bin
       2's ray and names bin 2 again, so either a free slot idles while a
       bin holds rays or the stale head is released twice and one tag gets
       two responses.
     - low
     - A new turn starts only in a cycle after one without a release, from
       a choice made on the counts of that cycle, so it never names an
       empty bin and no entry is released twice. Register writes apply to
       choices made after them.
     - bin unit test, single-ray bins released in consecutive cycles;
       assertions on the release of a free entry and on the counts; proof
       ``bin lists``
   * - The stated wait bound assumed one turn of the ray's bin, but a ray
       96th in its bin needs three of its bin's turns with other bins
       between them.
     - low
     - The specification states the bound in turns from the position in the
       bin, BIN_SKIP and the number of bins, and none in cycles, because
       slots can be held by rays that wait for a resume.
     - bin unit test, bound checked at every turn start; proof ``bin
       bound``
   * - A ray accepted in cycle t is neither buffered nor in a slot in cycle
       t+1. A window write then passes the idle check and the ray starts
       under the new window.
     - low
     - IDLE requires no claimed buffer entry, and a ray holds its claim from
       acceptance until its release or retirement.
     - ``make test``: case ``window_after_accept``; control unit test
       (PSLVERR while entries are claimed)
   * - Every case starts with a ray whose root is procedural. It takes a
       slot and answers with a candidate, and makes no first push. The bin
       buffer counts it and the scheduler, which counted first pushes, does
       not, so from then on every turn that ends on a multiple of 32
       releases straddles two age classes (124 of 184 turns in
       ``bench_bounce``).
     - medium
     - Traversal control marks the first step of every new ray, whatever
       it does, and the scheduler's epoch counts that mark, so both count
       the rays that take a slot.
     - top-level monitor ``tb_turns`` in every case (the rays of one turn
       take one class); scheduler unit test with rays counted without a
       push and merges on them; traversal unit test (each new ray counted
       once, in order); proofs ``sched order`` and the merge tasks
   * - A ray reaches an empty buffer with a slot free in the cycle after
       another ray's release. The RTL, the unit test's model and the cache
       model put it in its bin, because a buffered release and a bypass
       would meet at the output register, but the specification said it is
       released at once.
     - low
     - The specification states the exception and the cycle from which a
       turn can start on that ray. The cost is at most three cycles for
       such a ray (two rays a run take the bypass in ``bench``).
     - bin unit test (model of the rule); proof ``bin checks`` (idle slot
       assertions)

Release 1.3 review
------------------

A reading of the release 1.3 landing found two faults in its checks rather
than in the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - bench_malformed took 210,702 cycles in the instrumented build and
       205,625 in the plain one. The testbench drew a ray gap inside the
       condition that decides whether a ray may be sent, which the plain
       build evaluates in cycles where the instrumented one does not, so
       the two builds drew different stimulus from then on and the
       benchmark figures moved with the build.
     - medium
     - The testbench draws from streams of its own in the DPI library, and
       no draw sits inside a condition.
     - ``make build-check`` in ``make ci`` (14 cases, every printed figure);
       three simulator seeds give the same cycles (test plan, Cycle counts
       and the build)
   * - The scheduler's order proofs ran at 2 slots, where a merge with a
       candidate in each class cannot occur, and the 4-slot order proof did
       not finish, so the properties that the merge can break were proved
       nowhere the merge happens.
     - medium
     - Those properties (no issue of a slot that is not ready, candidates
       ready and in their class, no slot named by two candidates, live
       counts equal to class members) are proved at 4 and 8 slots by
       k-induction.
     - proofs ``merge_slots4``, ``merge_slots4_epoch2`` and
       ``merge_slots8``; cover task ``cover_slots4``; scheduler unit test
       with merges beside age picks of each class

Release 1.4 review
------------------

These faults of release 1.4 lie in traversal control, the visit rule of the
specification, the layout constraints and two flow targets. Rules that the
specification left open, but that the RTL already kept, are stated in the
interface specification and have no row.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A ray at visit count 2 under VISIT_LIMIT 2 gets a candidate on the
       first triangle of a line and is answered with ignore. Traversal
       control reads the line again for the second triangle as a new visit,
       so the ray ends with VISIT_LIMIT before the second candidate goes
       out, and under VISIT_LIMIT 3 it ends with VISIT_LIMIT instead of HIT.
     - medium
     - The rest-of-line branch of the resume fetches the line with no visit
       check and no increment. The reference model never counts that read
       either, and its option to count it is gone.
     - traversal unit test (re-read at the limit, count read back); cases
       ``reread_limit2``, ``reread_limit3``, ``reread_limit4``,
       ``reread_limit_tlas``, ``reread_limit_blas`` and
       ``reread_limit_wide``; mutant m75
   * - The specification ended a ray whose visit count equals VISIT_LIMIT,
       and a write of VISIT_LIMIT applies to rays in flight, so a ray past a
       lowered limit would never end. The RTL ends it.
     - low
     - The specification and the reference model end a ray whose count is
       VISIT_LIMIT or more.
     - no case lowers VISIT_LIMIT under a ray, so the change is by reading
   * - Every unit layout was signed off with no load on its outputs and an
       ideal edge at its inputs, so neither half of a path between units
       paid for the route between them. The register outputs of xrt_ctrl to
       five units, the slot release of xrt_return and rst_n to every unit
       were the widest of them.
     - medium
     - The constraints drive every input through a BUFx4 that sees the edge
       of a routed wire, load every output with a route and a repeater pin
       for each receiving unit, and give the ports the kit's slew limit.
       Drive and load apply to setup and the limits, and hold keeps the
       budgets' unloaded ports. Every unit was laid out again under them.
     - ``make pnr``, all twelve units met at WC and BC and proved equal
       (layout notes)
   * - Under ``make -j`` the equivalence step of a unit layout started
       together with the layout, and could read the previous run's routed
       netlist or a stages folder being rewritten.
     - low
     - The equivalence step depends on the layout.
     - ``make -n`` order of ``pnr-unit``, one-off
   * - The four-state top-level build listed its testbench files by hand and
       missed the turn monitor, so every case of ``make test-top-four-state``
       failed to elaborate.
     - low
     - The four-state run takes the testbench files of the two-state build.
     - ``make test-top-four-state`` (test plan)
