Proofs
======

We prove a few properties of the control units with SymbiYosys, at sizes
small enough for the solvers, on behaviour that random simulation reaches
rarely: single delivery, exclusive ownership of a line or slot, ordering, and
progress within a bound. Each harness in ``dv/formal`` instantiates one unit
with a reduced configuration and keeps a shadow model of every slot or miss
register. What the neighbouring units, the shader and the memory may do is
stated as assumptions taken from the interface specification. The properties
are shadow counters and one-expression assertions, because the proof front
end reads no SVA implications or sequences. The same rules are written as
concurrent assertions at the end of each unit, where they run in every
simulation with assertions on.

``make formal`` runs every task of the table below, four at a time and the
longest first, each with a limit of 1,800 s. The return unit's progress task
takes about 340 s on a quiet machine and more than 600 s beside the other
checks of ``make ci``. A task passes only when the engine proves every assertion
(to the stated depth for a bounded task), or reaches every cover point in a
cover task. A counterexample, an undecided
result, a tool error or the time limit fails the target. The last line counts
the tasks that passed and failed.

Reductions
----------

- Payload fields that only pass through a unit (hit and candidate fields, log
  detail, line data) are tied to zero, and every register without a reset
  starts at zero. The front end then removes the data storage, which leaves a
  few hundred state bits. Control state is reset as in the design.
- Slot, register and line numbers take a few values, enough for two requests
  to meet on one slot, register or line. The return unit and the scheduler
  run with 2 slots and the miss registers with 2 registers and 4 lines,
  because at 4 slots and 4 registers their tasks do not finish within
  600 s. With 4 miss registers the progress task is proved
  (``progress_regs4``), but the order task does not finish within 600 s.
  A merge of age classes with a candidate in each of the two classes needs
  three live slots, so the scheduler's cover task ``cover_slots4`` runs at
  4 slots with one ray an epoch. It reaches every merge point, the merge
  with two candidates included, by cycle 10. The age class properties are also proved at 4 and
  8 slots by k-induction (section Scheduler). The pick and the starvation
  bound are proved at 2 slots only, because the order task at 4 slots did
  not finish within 600 s.
- The fetch harness runs the whole fetch unit (tags, data RAM, miss
  registers, waiter lists, replay, overflow list, S1 to S4 and the credits)
  with 4 slots, 2 sets of 2 ways and pipe FIFO depths of 2 (box), 3
  (triangle) and 2 (transform). Each proof task runs with 2 miss registers,
  where the overflow list holds two rays, and again with 4 (``_regs4``),
  where it is never used. Lines 0 to 4 lie in the window and
  lines 5 to 7 outside it, so set 0 holds three lines and evicts. Line data,
  ray data, the ray time, the mode and the triangle mask are tied to zero.
  The slot, kind, line, half and record kind (static or motion) of each pick
  stay free. Its tasks restate, as shadow
  properties, what the unit's concurrent assertions ``credits_in_range``,
  ``line_in_one_place`` and the ``waiter_*`` checks test in simulation.
- The fetch harness assumes that the scheduler picks a slot only while the
  slot has no visit in the unit, that a motion record pick is an instance
  pick with the half bit clear (as traversal control forms it), that the
  memory sends exactly the beats of each accepted read (four for a line or a
  motion record, two for a record half, RLAST on the last, bursts of
  different IDs interleaved, an error on any beat), that a
  pipe returns one credit for each line it was handed in an earlier cycle,
  and that INVALIDATE is written only while the unit is idle. ARREADY, the
  error port's ready and the picks are otherwise free.
- The fetch tasks ``waiters``, ``lines`` and ``bursts`` are proved by
  k-induction (smtbmc with yices, induction depth 4). Each asserts
  strengthening invariants beside its properties: every visit in the unit is
  in exactly one place with its own kind, line, half and record kind, only
  instance visits and instance registers carry the motion bit, each waiter
  list is
  a chain of distinct parked slots from its head (or the walk position) to
  its tail, the register table and the AR queue follow the burst shadow, the
  walk and the pending walk carry their register's line and error flag, and
  a hit or a walk holds the way it reads. Without them abc pdr does not
  finish these three tasks within 600 s. The ``credits`` task needs no
  strengthening and runs on abc pdr.
- Progress tasks hold every ready input of the environment high and check a
  cycle bound. The other tasks leave every ready input free.
- Each harness has a cover task that reaches, within 40 cycles, the events
  its assumptions could wrongly exclude (a resume command, a retired ray's
  response, a free, a dropped stale resume, a dropped resume refused twice by
  error responses, an error burst, a pick after several others). The fetch
  cover task reaches a merge into a register whose read is outstanding
  (cycle 7), an overflow release (12), an AXI_READ ending (13), a motion
  lookup that hits a cached line (14), a record's later delivery handed off
  from the line buffer (15), the same for a motion record (17), each pipe
  holding its full FIFO depth (transform 16, box 18, triangle 19) and an
  install that evicts a valid way (24). The miss-register cover task
  also reaches a motion lookup that joins a filling motion register, an
  error on the last beat of a motion read, and the replay start of a
  failed motion read.

Stack manager
~~~~~~~~~~~~~

The stack harness drives the unit as traversal control does and answers its
spills and fills with a memory model. The unit runs with 2 slots and the
full ring of 16 entries in halves of eight, with the stack limit of 256.
Pushes reach the unit aligned to a ring of 16, and up to seven of them must
stay within two halves, so the ring cannot be reduced. The depth and block
fields keep their full widths. The unit's own queues (8 spills, 64 open
writes, 8 landings) are fixed in the RTL and cannot be reduced through the
configuration.

- Traversal control sends one step of a ray at a time, two cycles after a
  grant that saw hold low and no recorded fault. Pushes of one to seven
  entries (placed on the ring from the depth up, with their mask bits),
  pops, BLAS entry and BLAS exit are separate operations. A pop waits
  for its response, and a parked pop for its wake, after which the ray
  retries or ends. A ray ends only while no pop response is due, and its slot
  takes a new ray once ``slot_axi_busy`` has been seen low. A ray whose
  grant saw a fault can only end. An ending never reports the stack's fault
  (``fault_taken`` is low), so the unit logs every recorded fault when the
  ray ends. Stacks are kept to 32 entries (blocks 0 to 3).
- Every pushed entry is zero except one marked entry (0x80000001), which the
  environment may place once per run at any push of either slot. The shadow
  keeps its slot and position, or notes that the unit holds it as the
  continuation. The checks read bits 31 and 0. The unit moves entries as whole
  words and decides nothing on their value, so the marked entry stands for
  every entry of every ray.
- The memory takes a write only while fewer than 2 of its writes are open,
  answers writes and fills in order, with any latency and any error. A fill
  returns any data for a block with an open write, a failed last write or no
  write at all, for a block written while the fill is open, and with a read
  error.
- The tasks without ``window`` in their names keep every block inside the
  window. The window's bound registers have no reset and constant inputs
  there, so the front end folds them to their settled values.
- The tasks with ``window`` in their names take the window base, the window
  size in lines and the spill base as free values that hold from the first
  cycle on. They keep the alignment of their registers (128 bytes for the
  window, 1 KB for the spill base), at most 2^30 lines and a limit below
  2^48. The unit's bound registers settle four cycles after the first cycle,
  before any ray can spill. Because a stack holds at most 32 entries, the
  four blocks of a slot lie in one 128-byte line, so a slot's blocks are
  either all inside or all outside the window, and a window edge can fall
  between the two slots. A block whose address passes 2^48 counts as outside.
- The shadow tells from the stack depth alone when a ray first writes each
  block, as the interface specification states it (Stack spill and fill): a
  TLAS push that takes the stack past 8 x (b + 2) entries writes block b, as
  does the first push of a BLAS whose stack starts at 8 x (b + 2), and a
  BLAS push that takes the stack past 8 x (b + 1) entries while block b
  holds BLAS entries. A BLAS entry writes nothing, and only the first of
  these events counts for each block of a ray. The shadow reads no signal
  inside the unit. The harness computes each block's address as spill
  base + slot x 1024 + block x 32 and checks the whole 32 bytes against
  the window.
- abc pdr does not converge on either property. Runs of 3 to 8 minutes, some
  with one ray, one open write, no BLAS operations or a depth of 6, end with
  the frame count still rising. The tasks are therefore bounded checks from
  reset, at depths that finish within 600 s on a loaded machine. The
  ``window`` task runs at 14 cycles, a bound set when the harness had a
  ring of 4 and the task took 1,035 s at 15 cycles.
- A quiet environment keeps one ray on slot 0 with no AXI errors and no
  stalls. Its traces are traces of the full environment. The ``order_quiet``
  and ``entries_quiet`` tasks also leave out BLAS entry and exit, which makes
  each cycle cheaper for the solver. So do ``window_quiet`` and
  ``window_log``.
- The cover task uses the quiet environment with BLAS operations. Within 24
  cycles it reaches a spill of the marked entry (cycle 10), a fill request
  (15) and the fill of the marked entry's block after its write response
  (16). The ``cover_tlas`` task reaches the same events without BLAS
  operations, at the same cycles.
- With halves of eight, the pop of an entry that came back from memory
  needs about 25 cycles from reset in a BLAS and about 35 in TLAS mode,
  where a refill brings back the block below the eight entries on chip.
  Cover tasks that also asked for such a pop, a wake after a fill and a
  BLAS entry whose continuation is off chip reached 22 cycles (smtbmc) and
  21 cycles (btormc) before the limit of 600 s, so these events are not
  covered.
- The ``cover_window`` task uses the full environment with a free window.
  It reaches a push that first writes a block outside the window (cycle 8),
  the WINDOW fault (11), a live ray with that fault and no AXI traffic left
  (11), a first BLAS push that writes an older TLAS block outside the window
  (11), a WINDOW log entry (12) and a WINDOW fault of slot 1 after a spill
  write of slot 0 was taken (12). The wake of a parked ray by its WINDOW
  fault and a push of a ray eight cycles after it wrote a block outside the
  window are not cover points. The unit records the fault in the cycle
  after the spill, so the ray takes at most two more steps after the one
  that spills (``window_log`` checks this for one ray in TLAS mode), and
  neither event is expected to arise.

Scheduler
~~~~~~~~~

The scheduler harness drives pushes, frees, the count of new rays and the
fetch unit's ready as traversal control and the fetch unit do, and keeps a shadow of each slot's
state and of the age order. The unit runs with a starvation period of 4 and
an express FIFO of 2. The ``order`` and ``progress`` tasks and their
``_epoch1`` versions run at 2 slots on abc pdr. A merge with a candidate in
each class cannot arise there, so the ``merge`` tasks check the properties
that a merge can break at 4 slots (one and two rays an epoch) and at 8
slots (one ray an epoch):

- an age or starvation read takes a ready slot
- each class candidate is a ready slot of its own class, and no two
  candidate registers name one slot
- the epoch, the age class of every live slot and the live count of every
  class follow the shadow, and a new class holds only its first ray
- an age pick never passes a ray of an older class that was ready in the
  cycle before

These tasks are proved by k-induction (smtbmc with bitwuzla, depth 3). Each
asserts strengthening invariants beside its properties:

- every queued slot is in at most one place (the ready set, an entry of the
  express FIFO or the express order, the RAM read, the spare or the output
  register), and every slot in one of them is queued
- the two FIFOs keep their pointers in step with their counts
- a slot holds an age class exactly while it holds a ray, and the count of
  new rays in the epoch follows the shadow
- the spare register is used only behind a full output register and never
  beside a read in flight
- a slot ready for two cycles has a candidate in its class unless a
  starvation turn claims it

The ``merge`` tasks leave out the request carried by a pick and the
starvation bound, which would need more invariants.

Bounded checks of the same properties from reset, without the invariants,
were too slow to cover the merges and the picks after them. In hand runs at
4 slots with one ray an epoch, smtbmc with bitwuzla spent 54 s on step 12
and 78 s on step 13, and with express pushes left out it still needed about
8 minutes for 20 steps. abc bmc3 needed 205 s for the first 11 steps.

The properties of the ``merge`` tasks are also concurrent assertions of
the scheduler (``no_issue_unready``, ``cand_in_class``, the pair checks of
``gen_pairs``, ``live_matches_class`` and ``new_class_empty``), which run in
the scheduler unit test, its four-state runs included. The age order is
checked there against the testbench's reference, and the testbench asserts
the strengthening invariants and the age classes against its own slot
model (``a_proof_places``, ``a_proof_fifos``, ``a_proof_candidates`` and
``a_proof_classes``).

Bin buffer
~~~~~~~~~~

The bin harness drives ``xrt_bin`` with 4 entries, 4 bins and 4 rays an
epoch, as intake does. It offers a ray only while fewer than four rays are
claimed, and ``slot_ready``, MODE and BIN_SKIP are free in every cycle.
CELL_EXP is 0, every direction is +0, and each origin is 0.0, 1.0, 2.0 or
3.0 on x and 0.0 or 1.0 on y, so the harness knows each ray's bin from its
own short copy of the key: the x cell under CELL, the y and x cell parities
under CELL_OCTANT and 0 under OFF and MODE 3. The key over all origins is
left to the unit test. The entry carries the origin, the direction, the
harness's bin and a mark, so the RAM holds only what the checks read.

- The harness keeps a shadow of the buffer from the ports alone: the ray in
  the input stage, the rays in the buffer and the claims of the last two
  cycles. A claim while the shadow buffer is empty is a bypass. A turn
  start shows at the ports as a buffered claim after a cycle with a free
  slot and no claim, because a turn in progress claims in every such cycle.
- Rays carry no tags. The environment may mark one ray as the first and one
  as the second followed ray, each in the unit at most once at a time. The
  marks are free, so what the tasks check for the marked rays holds for
  every pair of rays. Tags given in turn would not do, because a ray can wait
  in its bin while any number of later rays pass it.
- The performance outputs may pulse in the cycle of their event or in the
  next one, since the interface specification does not fix that cycle. The
  unit pulses in the next cycle.
- The ``checks`` task proves the unit's own assertions: those of
  ``xrt_bin`` on its counts, lists, free entries, turn rules, idle slots,
  output timing and choice, the summary check of its free-entry allocator
  and the address checks of its RAM. They lie in blocks that synthesis
  leaves out, and read_slang defines SYNTHESIS itself unless it is given
  ``--no-synthesis-define``, so this task alone reads the sources without
  it. The other bin tasks read the unit as synthesis does. The allocator's
  check of free bits past the last entry does not exist at 4 entries, which
  fill one group exactly.
- For k-induction the ``checks`` task adds two harness invariants, which
  are proved with the rest. The harness's shadow of the input stage and the
  buffer equals the unit's ``stage_valid`` and ``held``, because the offer
  rule counts claims at the ports while the unit checks its free entries.
  The head kept for a turn in progress, or for a choice made after a cycle
  without a claim, is the head of its bin, because a slot that stays busy
  can leave a wrong head unread for any number of cycles. smtbmc with yices
  proves the task with a base case of 20 cycles. From reset that reaches a
  full buffer and several turns, so a fault that shows within 20 cycles
  gives a trace from reset rather than a failed induction step. abc pdr
  proves the same assertions without the invariants, but took 340 s.
- With the turn start held back until the output register is empty
  (``start_ready`` also gated by ``out_valid``), a slot is left idle for two
  cycles after each turn. The ``checks`` task fails on such a copy at
  cycle 7, on the two idle-slot assertions, while ``flow``, ``order``,
  ``bound`` and ``cover`` pass on it.
- The ``order`` and ``bound`` tasks are bounded checks from reset. On
  ``order`` abc pdr was still at frame 8 or 9 after 5 to 15 minutes in
  three runs, and at frame 7 after 3 minutes at 2 bins. On ``bound`` it was
  at frame 9 after 7 minutes. abc bmc3 takes about 20 s for the first 13
  steps of ``order`` but 3 minutes for the 14th, about the same at 2 bins
  or with MODE and BIN_SKIP held, and smtbmc with yices was slower. We take
  the cause to be that a wrong release needs a read of a freed entry that
  still holds a mark, and no engine finds the invariant over the bin lists
  that rules such a read out. At 16 cycles the ``bound`` task reaches about
  six turns, so it can fail only for a low BIN_SKIP and a ray near the head
  of its bin. The unit test checks the bound on every turn at every size.
- The cover task reaches, within 40 steps, a bypass (step 3), a bypass
  refused in the cycle after a claim (4), a full buffer (7), a turn that
  goes to a bin holding fewer rays than another, which only the skip rule
  does (10), and a turn end at the epoch boundary while its bin still holds
  a ray (11). The override is seen two cycles after its turn starts and the
  epoch end three cycles after its release, so both happen within the 14
  cycles of ``order``.
- The unit test also runs the harness on random stimulus in the four-state
  simulator, where every property is a concurrent assertion (``make
  test-bin``).

.. list-table::
   :header-rows: 1
   :widths: 36 12 14 10 14 14

   * - Property
     - Harness, task
     - Sizes
     - Engine
     - Result
     - Depth
   * - A buffered claim leaves exactly two cycles later and a bypass one
       cycle later, and nothing else leaves. A claim needs a free slot and a
       ray, a bypass needs an empty buffer and no claim in the cycle before,
       the buffer never holds more than its 4 entries, and every ray offered
       and not yet claimed is in the input stage or in the buffer.
       ``perf_written`` pulses once for each ray written and never for a
       bypass, and ``perf_turn`` once for each turn start that the ports
       show, each in the cycle of its event or the next one.
     - ``bin`` ``flow``
     - 4 entries, 4 bins, epoch 4
     - abc pdr
     - proved
     - unbounded
   * - The first followed ray is released only while it is in the unit, so
       exactly once. The second is never released ahead of the first when it
       entered the first's bin while the first was in the unit.
     - ``bin`` ``order``
     - 4 entries, 4 bins, epoch 4
     - abc bmc3
     - no failure
     - 14 cycles
   * - With every slot free and BIN_SKIP fixed, a ray that is p-th in its
       bin when written is released within p turns of its bin and within
       p x (BIN_SKIP + 4) turns in all.
     - ``bin`` ``bound``
     - 4 entries, 4 bins, epoch 4
     - abc bmc3
     - no failure
     - 16 cycles
   * - The assertions of ``xrt_bin`` hold. The rays in the bins and the free
       entries add up to the 4 entries, each entry is either free or in
       exactly one list, and each list runs from its head through as many
       entries of its own bin as it counts, ending at its tail. The
       allocator's summary names the lowest free entry. A write takes a free
       entry, and a release takes the head of a bin that holds a ray. A turn
       never passes the epoch boundary, a free slot is never left idle during
       a turn or for two cycles while the buffer holds a ray, the output
       follows its claim, and every turn goes to the bin the choice rule
       gives. The RAM is addressed within its words.
     - ``bin`` ``checks``
     - 4 entries, 4 bins, epoch 4
     - k-induction
     - proved
     - unbounded

The bin tasks were run on their own with SymbiYosys, two side by side on a
machine with a load of about 10 on 8 cores:

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 12

   * - Task
     - Depth
     - Result
     - Time
   * - ``flow``
     - unbounded
     - pass
     - 24 s
   * - ``order``
     - 14
     - pass
     - 189 s
   * - ``bound``
     - 16
     - pass
     - 50 s
   * - ``cover``
     - 40
     - pass
     - 3 s
   * - ``checks``
     - unbounded (base case 20)
     - pass
     - 80 s

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 36 12 14 10 14 14

   * - Property
     - Harness, task
     - Sizes
     - Engine
     - Result
     - Depth
   * - A response of a ray answers the one message outstanding for its slot,
       with its kind. A retired ray gets one final response, in order. A slot
       is freed once, after its final response.
     - ``return`` ``responses``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - Every outstanding response, free and resume command leaves within 24
       cycles when the shader and traversal never stall, with rays retired at
       intake in any cycle.
     - ``return`` ``progress``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - A command leaves only for a resume that quoted the waiting handle in
       the cycle it was accepted, early resumes included.
     - ``return`` ``resume``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - The same, for resumes that do not quote the number of the slot's next
       candidate (stale handles, second commands, other slots), without
       retired rays.
     - ``return`` ``resume_stale``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - A resume that is to be dropped is held at the check stage at most two
       cycles in a row, whatever the shader, intake and traversal do. Every
       return task checks it, and this one leaves every ready input free.
     - ``return`` ``responses``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - Every pick is of a pushed slot and carries its request, so a slot is
       picked once per push. A pushed slot is picked within the starvation
       bound (four picks for each slot, plus 24).
     - ``sched`` ``order``
     - 2 slots, starvation period 4
     - abc pdr
     - proved
     - unbounded
   * - A pushed slot is picked within 48 cycles when the fetch unit never
       stalls.
     - ``sched`` ``progress``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - The epoch, every slot's age class and the live count of each class
       follow an independent model of the age order, merges included. Only
       ready slots are read, each class candidate is a ready slot of its own
       class, no two candidate registers name one slot, and an age pick
       never passes a ray of an older class that was ready the cycle
       before. The ``order`` and ``progress`` tasks run with two rays an
       epoch, and the two tasks below with one ray an epoch, so that every
       push turns the wheel and the reused class is often still live.
     - ``sched`` ``order``, ``order_epoch1``
     - 2 slots, starvation period 4
     - abc pdr
     - proved
     - unbounded
   * - The bounds above, with one ray an epoch.
     - ``sched`` ``progress_epoch1``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - Only ready slots are read, each class candidate is a ready slot of
       its own class, no two candidate registers name one slot, the age
       classes and live counts follow the shadow, and an age pick never
       passes an older ray that was ready the cycle before, at sizes where
       a merge meets a candidate in each of its two classes.
     - ``sched`` ``merge_slots4``, ``merge_slots4_epoch2``,
       ``merge_slots8``
     - 4 slots (one and two rays an epoch) and 8 slots (one ray an
       epoch), starvation period 4
     - k-induction
     - proved
     - unbounded
   * - The CAM reports exactly the register that still holds a line in the
       same read shape (a node line, the same half of a static record, or a
       motion record). A register is allocated again only after its burst,
       error or not, has ended at its last beat (the fourth for a motion
       record) and its replay has released it. The free count equals the
       free registers. One read request leaves for each allocation, with its
       line and its length and half (a whole line for a node or motion
       record). A replay starts once per fill, after the last beat, with the
       burst's error and waiter flags.
     - ``mshr`` ``order``
     - 2 registers, 4 lines
     - abc pdr
     - proved
     - unbounded
   * - A read request leaves within 8 cycles of its allocation and a replay
       starts within 8 cycles of its last beat, when memory and replay never
       stall.
     - ``mshr`` ``progress``, ``progress_regs4``
     - 2 or 4 registers
     - abc pdr
     - proved
     - unbounded
   * - Every pick leaves the fetch unit at most once, as a hand-off to the
       pipe of its kind or as an ending (WINDOW for a line outside the
       window, AXI_READ for one inside), with its line and, for a record, its
       half and kind. Until it leaves it is held in exactly one place (a stage, a
       waiter list or the overflow list). A slot joins a waiter list once and
       is delivered from the register it joined. A new register starts with an empty list, and a
       register is released at its last waiter's delivery.
     - ``fetch`` ``waiters``, ``waiters_regs4``
     - 4 slots, 2 or 4 registers
     - k-induction
     - proved
     - unbounded
   * - A line that is valid in the tags is on no node-line register that
       still takes waiters, and no two registers that take waiters hold the
       same line, record half or motion record. The lookup at S1 never finds a whole line in both places. A line
       read from the data RAM at S2 is the line held in the way it reads.
     - ``fetch`` ``lines``, ``lines_regs4``
     - 4 slots, 2 or 4 registers, 2 sets of 2 ways
     - k-induction
     - proved
     - unbounded
   * - A register is allocated only when free, and its read request leaves
       once, so an ID is reused only after the last beat of its burst, error
       or not. The fetch unit drives the miss registers as the ``mshr``
       harness assumes: a replay starts after the last beat with the burst's
       error flag, the first delivery marks a started register, the release
       comes with or after that mark once every beat has arrived, and an
       instance waiter joins a live register. Every delivery carries its
       burst's error flag.
     - ``fetch`` ``bursts``, ``bursts_regs4``
     - 4 slots, 2 or 4 registers
     - k-induction
     - proved
     - unbounded
   * - For each pipe, the credit count plus the lines in S3, in S4 and in the
       pipe equals the pipe's FIFO depth. The count therefore never goes
       below zero or above the depth, and a pipe never holds more lines than
       its FIFO depth.
     - ``fetch`` ``credits``, ``credits_regs4``
     - 4 slots, 2 or 4 registers, depths 2, 3, 2
     - abc pdr
     - proved
     - unbounded
   * - A fill reads a block only after every write of that block taken by
       memory has its response, the last one without error. Spills and fills
       name a block that the ray can hold, and a slot has one fill in flight.
     - ``stack`` ``order``
     - 2 slots, ring of 16, 32 entries
     - abc bmc3
     - no failure
     - 15 cycles
   * - Every pop is answered two cycles later, with an entry or parked, and a
       retry is never parked. A popped entry is the marked one exactly when
       the shadow has the marked entry on top, or as the held continuation.
       A wake goes to a parked ray and says whether its pop was a BLAS exit.
       Spills and fills name a block that the ray can hold.
     - ``stack`` ``entries``
     - 2 slots, ring of 16, 32 entries
     - abc bmc3
     - no failure
     - 17 cycles
   * - The ``order`` properties for one ray in TLAS mode, with no errors or
       stalls.
     - ``stack`` ``order_quiet``
     - 2 slots, ring of 16, 32 entries
     - abc bmc3
     - no failure
     - 21 cycles
   * - The ``entries`` properties for one ray in TLAS mode, with no errors or
       stalls.
     - ``stack`` ``entries_quiet``
     - 2 slots, ring of 16, 32 entries
     - abc bmc3
     - no failure
     - 21 cycles
   * - No spill write or fill read leaves for a block outside the window,
       and the whole 32 bytes of each lie inside. A WINDOW fault follows only
       a first write of a block outside the window. A push that first writes
       such a block leaves its ray with the WINDOW fault, or with another
       fault after an error response, by the time its slot has no AXI
       traffic left. A WINDOW log entry names its slot and bits 31:0 of the
       address of one of the slot's blocks outside the window.
     - ``stack`` ``window``
     - 2 slots, ring of 16, 32 entries, free window
     - abc bmc3
     - no failure
     - 14 cycles
   * - The ``window`` properties for one ray in TLAS mode, with no errors or
       stalls.
     - ``stack`` ``window_quiet``
     - 2 slots, ring of 16, 32 entries, free window
     - abc bmc3
     - no failure
     - 21 cycles
   * - The ``order`` properties with a free window.
     - ``stack`` ``order_window``
     - 2 slots, ring of 16, 32 entries, free window
     - abc bmc3
     - no failure
     - 15 cycles
   * - The ``entries`` properties with a free window.
     - ``stack`` ``entries_window``
     - 2 slots, ring of 16, 32 entries, free window
     - abc bmc3
     - no failure
     - 17 cycles
   * - A live ray has no AXI traffic before the shadow has it write a
       block, so a BLAS entry writes nothing, and neither does a BLAS that
       never pushes. Spills and fills name a block that the ray can hold.
     - ``stack`` ``window_entry``
     - 2 slots, ring of 16, 32 entries, free window
     - abc bmc3
     - no failure
     - 15 cycles
   * - With endings that never take the fault, every block outside the
       window that a ray first writes gives exactly one WINDOW log entry of
       its slot. This holds whether the ray ends before the spill is
       checked, in the same cycle or later, and whether it already has the
       fault of an earlier block. The entry comes within 8 cycles once the
       ray has ended and its slot has no AXI traffic left. No operation of
       the ray comes later than four cycles after that push, because the
       grant two cycles before it saw the WINDOW fault.
     - ``stack`` ``window_log``
     - 2 slots, ring of 16, 32 entries, free window, one ray in TLAS mode
     - abc bmc3
     - no failure
     - 21 cycles

``make formal`` runs 45 tasks. The ten stack proof tasks and the bin
``order`` and ``bound`` tasks are bounded at the depths in the tables, and
every other task is an unbounded proof or a cover task. Its last full run,
inside a rehearsal of ``make ci`` on release 1.4, passed all 45 in 1,014 s
(the longest tasks: stack ``entries_quiet`` 484 s, return ``progress`` 469
s, bin ``order`` 448 s, bin ``checks`` 98 s). The stack
tasks were since run on their own with SymbiYosys, at most three side by
side on a machine shared with other jobs (a load of 2 to 13 on 8 cores), and
every one passed. Their times were:

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 12

   * - Task
     - Depth
     - Result
     - Time
   * - ``order``
     - 15
     - pass
     - 13 s
   * - ``order_quiet``
     - 21
     - pass
     - 19 s
   * - ``entries``
     - 17
     - pass
     - 149 s
   * - ``entries_quiet``
     - 21
     - pass
     - 279 s
   * - ``window``
     - 14
     - pass
     - 45 s
   * - ``window_quiet``
     - 21
     - pass
     - 269 s
   * - ``order_window``
     - 15
     - pass
     - 14 s
   * - ``entries_window``
     - 17
     - pass
     - 133 s
   * - ``window_entry``
     - 15
     - pass
     - 44 s
   * - ``window_log``
     - 21
     - pass
     - 186 s
   * - ``cover``
     - 24
     - pass
     - 22 s
   * - ``cover_tlas``
     - 24
     - pass
     - 25 s
   * - ``cover_window``
     - 24
     - pass
     - 35 s

The ``fetch`` and ``mshr`` tasks were run again once the motion record had
been added as a third read shape, two tasks side by side on a machine with
a load of 4 to 6 on 8 cores. All 13 passed:

.. list-table::
   :header-rows: 1
   :widths: 20 12 12

   * - Task
     - Result
     - Time
   * - ``fetch`` ``waiters``
     - pass
     - 19 s
   * - ``fetch`` ``waiters_regs4``
     - pass
     - 104 s
   * - ``fetch`` ``lines``
     - pass
     - 5 s
   * - ``fetch`` ``lines_regs4``
     - pass
     - 12 s
   * - ``fetch`` ``bursts``
     - pass
     - 5 s
   * - ``fetch`` ``bursts_regs4``
     - pass
     - 13 s
   * - ``fetch`` ``credits``
     - pass
     - 5 s
   * - ``fetch`` ``credits_regs4``
     - pass
     - 7 s
   * - ``fetch`` ``cover``
     - pass
     - 36 s
   * - ``mshr`` ``order``
     - pass
     - 3 s
   * - ``mshr`` ``progress``
     - pass
     - 4 s
   * - ``mshr`` ``progress_regs4``
     - pass
     - 38 s
   * - ``mshr`` ``cover``
     - pass
     - 2 s

The count of new rays comes with every first push, with no later push, and
alone in some cycles without a push, as for a ray that ends or answers with
a candidate at once. The age shadow counts it, and after an epoch advance
without a push the new class must be empty.

The ``sched`` tasks were run on their own with SymbiYosys once the count of
new rays had been added, three side by side on a busy machine. All 9
passed. A cover task stops once it has reached
every cover point, so its time does not depend on its depth.

.. list-table::
   :header-rows: 1
   :widths: 20 26 12 12

   * - Task
     - Depth
     - Result
     - Time
   * - ``order``
     - unbounded
     - pass
     - 31 s
   * - ``progress``
     - unbounded
     - pass
     - 24 s
   * - ``order_epoch1``
     - unbounded
     - pass
     - 33 s
   * - ``progress_epoch1``
     - unbounded
     - pass
     - 27 s
   * - ``merge_slots4``
     - unbounded (induction over 3 cycles)
     - pass
     - 5 s
   * - ``merge_slots4_epoch2``
     - unbounded (induction over 3 cycles)
     - pass
     - 5 s
   * - ``merge_slots8``
     - unbounded (induction over 3 cycles)
     - pass
     - 18 s
   * - ``cover``
     - 40, last point reached at cycle 11
     - pass
     - 6 s
   * - ``cover_slots4``
     - 40, last point reached at cycle 10
     - pass
     - 12 s

At 2 slots the ``cover`` task reaches an express push beside a pick at
cycle 3, a free at 4, a pick after three others at 9, and the merges by
cycle 11. A merge came at cycle 24 before the count of new rays was an input
of its own, because every epoch then needed pushes. Both cover
tasks run on smtbmc with bitwuzla. With yices they took 428 s (``cover``)
and 678 s (``cover_slots4``) on the same harness under a load of about 20.

The ``lines`` tasks needed one more strengthening invariant for the motion
bit. Without it, induction starts from a node lookup that carries the bit,
which the CAM keeps apart from the node register of its own line.

The ``return`` ``resume`` task covers a resume sent before its candidate
response is accepted. The return unit judges a resume against the slot state
in the cycle it accepts the resume, not at its check stage behind the
two-entry skid buffer. A resume held in the skid buffer while the shader
accepts the candidate is therefore dropped, as the specification requires
(Candidates and resume).

The ``stack`` ``order`` task covers a spill write error that reaches a slot
while one of its events asks for a fill. The slot control makes a fill ready
only while the slot has no fault, so no fill is issued for a block whose
write failed, and a fill reads only a stored block
(``fill_of_stored_block``).

Not covered
-----------

- The fetch proofs are of safety only. They show that no visit is lost or
  delivered twice, but no task bounds the time from a pick to its delivery.
  A task with 3 slots and 2 registers that asserts a bound of 100 cycles
  while the memory, the pipes and the error port never stall does not
  finish within 600 s on abc pdr, so it is not part of ``make formal``. The
  rule that holds a released overflow ray back from the last free register
  when S1 may take it only affects progress, so no fetch task checks it.
- The fetch harness checks no line data, because the data is tied to zero.
  A wrong way is caught only through the tags (``lines``).
- The stack proofs are bounded. The cover task finds the first spill of
  the marked entry at cycle 10, the first fill request at cycle 15 and the
  fill of a spilled marked entry at cycle 16. The bounds reach the first
  fills of a ray but no pop of an entry that came back from memory, and no
  wake after a fill, so those are checked in simulation only. The stack's
  own concurrent assertions (``no_block_lost``, ``no_block_twice`` and the
  others) are not part of the proofs.
- The stack order task checks each block. A fill may be issued while a
  later spill of another block of the same ray is still open, which the
  specification allows, so the rule that a fill waits for every earlier
  write of its ray is checked only in simulation (``fill_after_writes``).
- The window tasks other than ``window_log`` check the WINDOW fault once the
  slot has no AXI traffic left, not at the ray's next step. ``window_log``
  checks the next step at the harness's timing of a grant two cycles before
  each operation, for one ray in TLAS mode. The unit records the fault in
  the cycle after the spill is made, also while the spill queue waits for
  AWREADY, so the fault reaches a grant five cycles after the grant of the
  step that spilled. Traversal control's shortest way from a push to the
  ray's next grant, a procedural candidate answered at once, passes its
  output queue, the return unit and the resume check, which takes longer
  than that. No proof covers that path through traversal control and the
  return unit.
- With 32 entries a ray that has an AXI_WRITE or AXI_READ fault never
  writes a block outside the window, because its blocks lie all inside or
  all outside. The log entry of a spill outside the window of a ray that
  already has such a fault is checked by the stack unit test only.
- The window address rule also runs in simulation, as the top-level
  testbench's concurrent assertions ``a_spill_in_window`` and
  ``a_ar_in_window``. The WINDOW fault and log rules of the window tasks
  have no concurrent twin in the stack or the testbench.
- With 32 entries a slot's blocks lie all inside or all outside the window,
  so no ray writes one block inside and a later one outside, and no fill
  outside the window arises. The unit's fill check against the window is
  not exercised.

Mutant equivalence
------------------

``make mutants`` accepts a waiver that claims a mutant unobservable only
when eqy proves the mutated copy equal to the original RTL in the same run,
comparing the unit from its ports (``dv/mutants/prove_equivalent.sh`` with
the configuration in ``dv/mutants/eqy``). One row (m42) is waived with its
reason in ``dv/mutants/waived.tsv``. Two mutants were killed by directed
checks:

- The wide subtract's carry mutant (m23, whose line has since left the wide
  subtract, so the row left the table) differed in a subtraction whose far
  sum loses its leading bit while bits remain below the low rounding
  position. The operands p = 0x076DC00000000001 and q = 0x0774801000000000
  give 0x800003F5 against 0x800003F4 from the reference. The wide subtract
  test applies this vector.
- The PSLVERR reset mutant (m24) differs while reset is asserted and until
  the first transfer. The interface specification gives PSLVERR's value over
  that time (Clock and reset), and the control unit test checks it in reset.
  eqy does not decide this mutant on the control unit within 10 minutes.
