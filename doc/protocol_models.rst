Protocol models
===============

The miss, fill, replay and install rules of xrt_fetch and the spill and fill order of xrt_stack are checked as Murphi models with rumur. There are three models in dv/model: the node fetch at message level, the fetch pipeline cycle by cycle as xrt_fetch implements it, and the per-ray stack. The fetch models include the record policy, under which a static instance record is read as its own 64-byte half and a motion record as its whole line. Both are served to their waiters from the line buffer and never installed. Each one is sized at the smallest point where requests collide, and idle fields are undefined so that dead data neither multiplies states nor can be read unnoticed (rumur reports a read of an undefined value as an error). Rays, lines and line buffers are scalarsets where the model treats them alike, so rumur's symmetry reduction merges states that differ only by their names.

``make model`` generates, compiles (``cc -O2 -mcx16``) and runs every model in build/model with two checker threads (``MODEL_THREADS``). It fails when a model reports an error, when rumur is missing, or when a model runs past 300 s. It is not part of CI. Most models also run at further sizes, each made in build/model from its model file by setting constants (model.mk lists them). The build fails if a constant is not found.

Every model runs with ``--deadlock-detection stuck``, so a state with no enabled rule is an error. A finished system always has an enabled rule (invalidate, or the slot-free rule of the stack), so a stuck state means pending work that cannot move. Each model also has a rumur ``liveness`` property: from every reachable state a state in which every ray has completed must be reachable. xrt_fetch_pipe_records4 is the exception. Its liveness proof alone runs past the limit, so there the property is made trivially true and only safety and deadlock are checked.

Results
-------

Run times are with two threads. The rows are from one ``make model`` run of all eleven models on a shared host with a load average of about 4, which took 10 min 33 s with generation and compilation.

======================== ========================================== ========== =======
model                    sizes                                      states     time
======================== ========================================== ========== =======
xrt_fetch_msg            3 rays, 2 lookups each, 3 lines, 1 or 2    89,257     5 s
                         ways, 2 miss registers, 2-beat bursts,
                         2 line buffers, node lines only
xrt_fetch_msg_records    as xrt_fetch_msg with 2 lines, 1 lookup    62,046     3 s
                         per ray, node lines and record halves
xrt_fetch_msg_motion     as xrt_fetch_msg, node lines and motion    1,802,442  123 s
                         records
xrt_fetch_msg_shapes     as xrt_fetch_msg with 1 line, 3 miss       44,644     2 s
                         registers, 1 lookup per ray, all three
                         read shapes
xrt_fetch_pipe           3 rays, 2 lookups each, 2 lines, 1 or 2    124,516    38 s
                         ways, 2 miss registers, 2-beat bursts,
                         steal after 4, node lines only
xrt_fetch_pipe_regs3     as xrt_fetch_pipe with 3 miss registers,   12,210     7 s
                         3 lines and 1 lookup per ray
xrt_fetch_pipe_records   as xrt_fetch_pipe with 3 miss registers,   257,450    102 s
                         1 lookup per ray, node lines and record
                         halves
xrt_fetch_pipe_records4  4 rays, 1 lookup each, 2 lines, 3 miss     334,569    71 s
                         registers, record halves only, no
                         liveness
xrt_fetch_pipe_shapes    as xrt_fetch_pipe with 1 line, 3 miss      118,910    33 s
                         registers, 1 lookup per ray, all three
                         read shapes
xrt_stack                one ray, ring of 4 in halves of 2, depth   4,597,708  153 s
                         10, pushes of up to 3, 3 spill writes
                         outstanding, no overflow mark
xrt_stack_wide           one ray, ring of 6 in halves of 3, depth   646,182    21 s
                         9, pushes of up to 2, 3 spill writes
                         outstanding, overflow mark
======================== ========================================== ========== =======

All eleven runs pass. Each model was also checked against mutants of its own rules (below), and every mutant fails, so the checks can fail.

Message model
-------------

xrt_fetch_msg.m has one rule per message. A ray picks a line and looks it up. The lookup hits a valid way, joins the miss register that still takes waiters for the line, allocates a free register and issues its AR, or parks on the overflow list. The memory returns one beat at a time from any burst in flight, so bursts come back reordered and interleaved by ID, and any beat may carry an error. A beat for a register that is not fetching the burst's line is an error. At RLAST the register is queued for replay. A complete register has its fill-buffer row read into a free line buffer, which it holds until it is freed. One register walks at a time. It delivers to its waiters one at a time in any order, installs the line from its line buffer at the first delivery when no beat had an error (first invalid way, else the pseudo-LRU way), and frees the register after its last waiter. The first delivery is handed to the pipes by a separate message that reads the line buffer, so it can come any time later. Later deliveries read the way the first one installed. A line buffer can be loaded again only when no hand-off still reads it. A register with an error beat installs nothing and ends each waiter with AXI_READ. The overflow list releases its head whenever a register is free. Invalidate is allowed only when no register, ray or overflow entry is active. Both cache geometries are start states of one run.

Data is modelled as the line number. Every beat carries the line of the burst that returned it, and a ray checks both beats against the line it asked for.

A ray can also ask for one half of a line as an instance record (constant RECORDS). Miss registers are then keyed by line, record flag and half, so a line can have a whole-line register and one register for each half at once. A record register's burst is one beat into its own column of the row, and the other column keeps whatever it held. Every delivery of a record register is handed the line buffer, nothing is installed, and the ray checks only its own half. A record lookup that finds its line in the tags is served from there.

With constant MOTIONS a ray can also ask for a line as a motion record, the third read shape. A motion register is keyed by line and shape, so it takes only motion lookups of its line, and a line can then have a node register, two half registers and a motion register at once. Its burst carries every beat of the line, like a node burst, but every delivery is handed the line buffer and nothing is installed, like a record half. The ray checks the whole row. A motion lookup compares the tags first, like a record lookup, so a line cached as a node line serves it. An error on any beat ends every waiter at the last beat.

It checks:

- a ray gets only the data of its line and is delivered exactly once;
- a line is installed in one way at most, one register at most takes waiters for a key, and a line is never both installed and pending as a node line;
- every waiter of a register asked for the register's own line and read shape;
- a register is never allocated while beats of its previous burst are due;
- a line buffer is held by exactly one loaded register, and a walk never starts unloaded;
- waiter lists, waiting rays and the overflow list agree;
- every ray completes (liveness) and nothing deadlocks.

It leaves out the instance-leaf priority (replay order is free, which covers it), the window check, and AR backpressure.

Pipeline model
--------------

xrt_fetch_pipe.m has one rule per clock edge and follows xrt_fetch, xrt_fetch_mshr and xrt_fetch_replay signal by signal. The inputs of a cycle are the scheduler pick (or none) with the line a fresh ray asks for, one R beat with OKAY or an error, whether S2 is refused (no pipe credit, or an error hand-off held at S3), and which complete register a replay start takes when several are queued. In a cycle:

- S1 compares the tags, with the S2 install of the same cycle taken into account, and the CAM of registers that are not yet walking. A hit on the victim way is a miss, and a lookup of the installing line hits the new way. A hit goes to S2. A miss goes to the append stage, which allocates the lowest free register and its AR, or parks the ray on the overflow list.
- The append stage is never held, and its waiter lands on the list at the next edge. An append to the register being walked is forwarded into the last-waiter check.
- The walk offers its head waiter to S2, which takes it whenever S1 sends no hit there. The offer goes ahead of S1 after four unstalled cycles without a slot, and when S1 holds a lookup of the line whose first delivery is offered. It then holds a hit at S1 and the lookup of that line, and lets any other miss go to the append stage.
- The first delivery marks the register walking, installs the line from its line buffer when S2 goes, and reads the same buffer again at S3 in the next cycle. Later deliveries read the way it installed. An error walk ends every waiter with AXI_READ and installs nothing.
- A complete register is taken as the walk when there is none, or as the pending walk once the walk's own row has been read in full. The pending walk reads its row into the other line buffer and becomes the walk at the edge where the walk's last delivery is selected. Each column of a row is read in a cycle in which no R beat writes that column, and lands in the line buffer at the next edge. No register is taken while S2 holds a first delivery that is refused.
- A refused S2 holds S1, S2, the pick and the walk. R beats, the append stage, row reads, landings and the S3 hand-off go on.
- With records (constant RECORDS), the CAM is keyed as in the message model, a record burst is one beat into the record's column, every delivery of a record walk goes to S3 with its line buffer and installs nothing, and no register is taken while S2 holds a refused delivery that reads a line buffer (a first delivery or a record delivery).
- With motion records (constant MOTIONS), the CAM key includes the shape, a motion burst fills every column, and a motion walk is a record walk for S2, S3 and the start hold. A motion lookup at S1 sees the install of the same cycle like any other lookup, so a lookup of the installing line hits the new way.

It checks the same data, ownership and completion properties as the message model. Data reaches a ray from the data RAM, the installed way or the line buffer, so a buffer that is overwritten or read before it lands is caught. It also checks that a node lookup at S1 never finds its line both in the tags and in a miss register, that no append reaches a free register or a register after its first delivery, that every ray in the pipe is in exactly one stage, that the walk and the pending walk are exactly the registers taken for replay, and that no register is freed with beats due.

The walk, the pending walk and a third complete register meet on the two line buffers only with three miss registers, so the model also runs with three registers and one lookup per ray (xrt_fetch_pipe_regs3 with whole lines, xrt_fetch_pipe_records with whole lines and records). A record walk's later delivery held at S2 while a third register is taken needs four rays (two waiters on the record walk, one on each other register), which is xrt_fetch_pipe_records4. It looks up records only, so the tags stay empty and one way suffices. The base size has two registers, two lines and two lookups per ray, with whole lines only.

The three read shapes meet on one line only with three miss registers, so xrt_fetch_msg_shapes and xrt_fetch_pipe_shapes run one line, three registers, three rays and one lookup each, with node lines, record halves and motion records. At that size the three reads of the line can be outstanding together, a motion lookup can join a motion read or meet its walk and read again, and a motion lookup can meet the install of the node line. xrt_fetch_msg_motion adds motion records to the base size of the message model (three lines, two lookups per ray), where a line cached as a node line is evicted while motion lookups hit it. The pipeline model with motion records at its base size (three rays, two lookups each, two lines) had not finished after 300 s with 2.4 million states explored, so the pipeline model has no size where motion lookups meet a second lookup of the same ray.

It leaves out the window check, the ray record read, the S4 stage (a register after S3 that reads nothing the protocol owns), the pipe credits (a refusal is any cycle with S2 full), the instance-leaf priority, the round-robin start pointer (the start is free among complete registers), the AR queue, and the R stage register in front of the table (a beat of the model is a beat at that stage). The base size has 2 lines, so the 2-way geometry never evicts, and at the three-register size no lookup follows an eviction.

Stack model
-----------

xrt_stack.m models one ray's stack. The entry at depth p is pushed as (p, g), where g is a generation bit that flips on every push, and a reference copy of the stack is kept beside it. Every pop and the continuation at BLAS exit are compared with the reference. Popped entries are undefined on chip and in memory, so any read of a dead entry is caught as well.

The ray takes traversal steps in any order:

- an operation of 0 to PUSH_MAX pushes followed by at most one pop, with at least one of the two;
- BLAS entry in TLAS mode, which pops the continuation when the depth is above 0;
- BLAS exit with the BLAS stack empty and the continuation captured, which finishes the ray when there is no continuation;
- finish at TLAS depth 0.

The pushes of an operation are made in order, and those that would take the depth past the limit (MAX_DEPTH) are dropped, so the first ones are kept. A push that is dropped marks the ray, and a marked ray finishes with STACK_OVERFLOW. Spill writes return B responses in order, each OKAY or an error. A fill is one read of a whole block and lands OKAY or with an error. The ray ends at its next step after a recorded error, with AXI_READ or AXI_WRITE whether it is marked or not, and the slot is freed after its last response.

The quantized node pushes up to seven entries into a half of eight. The model keeps that relation as PUSH_MAX = HALF - 1, under which a push crosses at most one half boundary and can cross it with only two entries of its own half on chip. It can then claim the other half while that half's background refill is still in flight, where pushes of three needed six entries on chip. The smallest half where a push of HALF - 1 crosses from two entries is three, so xrt_stack_wide has a ring of 6, pushes of up to 2 and depth 9, which is the three blocks needed for a spilled block, its refill and a claim at once. The model maps block b to half b mod 2 by division, so a half of three follows the same rules as the design's half of eight. The smallest power-of-two ring with the relation (8 in halves of 4, depth 12) had not finished after 300 s with 3.2 million states explored, and the full ring needs a depth of 24 at least.

xrt_stack keeps the release sizes with pushes of up to three. A push of three from a half boundary then fills one half and claims the other, which the full ring never does, so the run covers more than release 1.0 needs. The overflow mark is left out of this run (MARKS 0) because the mark doubles the states and takes it past the time limit. Pushes past the limit are still dropped there, and the mark is checked in xrt_stack_wide.

It checks:

- every pop returns the value pushed at that depth, including TLAS entries after any BLAS;
- the continuation at BLAS exit is the entry that was on top at BLAS entry;
- a fill is issued only when the ray has no spill write without its B response;
- a fill lands only in a half that holds nothing live, and BLAS traffic never spills or claims the half that holds the TLAS top;
- a half is claimed only at the first entry of a block, and one operation claims at most one half when PUSH_MAX is not above HALF;
- no block is in both halves, each half holds a block that maps to it, and every live block is on chip, in a spill write or in memory, as is a continuation not yet captured;
- a ray finishes with STACK_OVERFLOW exactly when one of its pushes was dropped;
- the slot is always freed in the end (liveness) and nothing deadlocks.

It leaves out other rays (spill writes share one AWID, so their B responses only delay this ray's), the WINDOW check on spill and fill addresses, and the full ring of 16. Traversal control never sends pushes and a pop in one operation, so the model allows more orders than the design uses.

Decisions
---------

The models rest on the following rules, and the specification must state each of them.

Fetch:

1. A register is allocated at S1, and its CAM entry is valid from the next cycle. The ray's own append lands at the next edge from the append stage, which is never held.
2. S1 sees the miss registers as they were at the start of the cycle. A register freed when its last delivery is selected can be allocated from the next cycle.
3. A register stops matching in the CAM from the edge at which its first delivery is selected. A lookup at S1 of the line whose first delivery is offered in that cycle holds S1 for one cycle, because its append would land after the walk has passed the list. This holds for an error walk too.
4. An append to the walk lands before the walk checks for its last waiter. A register whose last delivery meets an append stays busy, and the appended ray is delivered next.
5. A replay takes the S2 slot whenever S1 sends no hit there (S1 empty or holding a miss).
6. The replay wait counts unstalled cycles only and restarts at every delivery. At four the delivery goes ahead of S1. A hit at S1 is then held, and a miss goes to the append stage in the same cycle.
7. A refused S2 holds S1, S2, the pick and the walk. R beats, the append stage, row reads, landings and the S3 hand-off are not held.
8. The victim is way 0 for one way. For two ways it is the first invalid way, else the pseudo-LRU way. The pseudo-LRU bit is updated on every S1 hit and every install, the hit last.
9. Released rays go ahead of picks while a register is free. A release that would race the lookup at S1 for the last free register waits a cycle.
10. An error walk ends every waiter with AXI_READ, including rays appended during the walk, and installs nothing.
11. A complete register is taken as the walk when no walk or pending walk exists, or as the pending walk when the walk's own row has been read in full. Its row goes into the line buffer that the walk does not use.
12. No register is taken while S2 holds a first delivery that is refused, because that delivery still writes the data RAM from its line buffer, and S3 reads the buffer once more in the next cycle. A row read lands at the edge after the read, which is never before the first delivery of the walk before has left S3.
13. Later deliveries of a walk read the way its first delivery installed. No other install can reach that way before the walk's last delivery has left S2.
14. A record register is keyed by line and half, a whole-line register by line. A line can have a whole-line register and a register for each half at once.
15. A record lookup looks up the tags first. When the line is cached as a whole line it is served from the cache, even while a record register for the same half still takes waiters. Only a whole-line lookup may never see its line in both places.
16. A record burst fills only its own columns of the row. The row read copies the whole row, and nothing reads the other half.
17. Every delivery of a record walk reads its line buffer at S3 and installs nothing. Rule 12 then covers every refused delivery that reads a line buffer, not only first deliveries.
18. A register is keyed by line and read shape (node line, record half with its half, motion record). A motion register takes only motion lookups of its line, and a motion lookup joins no other register. A line can have a node register, a register for each half and a motion register at once.
19. A motion lookup looks up the tags first, like a record half. A line cached as a node or triangle line serves it from the cache, even while a motion register of that line still takes waiters, and a motion lookup of the line installed in the same cycle hits the new way.
20. A motion burst fills every column of the row and completes at RLAST, like a node burst. An error on any beat is acted on only at the walk, so every waiter ends with AXI_READ after RLAST and the register is not reused before it.
21. Every delivery of a motion walk reads its line buffer at S3 and installs nothing, as in rule 17. Rule 3 holds for motion registers too, so a motion lookup after the first delivery reads again.

Stack:

1. In TLAS mode block b (entries b × half to b × half + half - 1) always sits in ring half b mod 2. In BLAS mode every BLAS block sits in the BLAS half.
2. The BLAS base is the TLAS depth after the continuation pop, rounded up to a half boundary (unchanged when it is already on one). The BLAS half is the half that the base block maps to in TLAS mode, which is half 0 when the TLAS is empty.
3. A push that claims a half holding another block with any live entry spills it first. No dirty state is kept, so a refilled block is written again when it is spilled again.
4. A background refill is started whenever the ray is in TLAS mode, no fill is in flight, and the newest block below the depth that is not on chip maps to a free half. This includes the pop that empties a half. The refill goes into the half that the block maps to.
5. Each slot has one fill at a time, shared by the background refill, the demand fill for a pop and the continuation fill. A pop that finds its entry off chip holds the ray until the entry lands.
6. A refill that was started but still waits for B responses counts as in flight at BLAS entry, so the continuation capture is armed and the read is issued after the B responses. If no fill has been started for the TLAS top at BLAS entry, the entry starts one. That read goes into the TLAS top half, which BLAS traffic never claims, so it is never dropped.
7. A landing fill places only live entries (below the TLAS depth, or between the BLAS base and the depth).
8. Once an error is recorded for a slot, no new fill is issued and landing fill data is discarded. Spill writes and the fill already in flight complete, and the slot is freed after the last response.
9. A B error for a ray that has already ended, or that already has a recorded fault, is logged only.
10. An operation makes its pushes first and its pop last. A push claims the half of its entry when that half does not hold the entry's block, which can happen only at the first entry of a block. With pushes of at most a half, an operation claims at most one half, and a refill in flight to that half is dropped whichever push of the operation claims it.
11. Pushes that would take the depth past the limit are dropped, and the earlier ones (the farther children) are kept. The ray stays marked until it ends, across BLAS entry and exit. The BLAS base counts toward the limit, so a BLAS entered within a half of the limit drops every push.

Counterexamples
---------------

Each case below is a failure of the models under another reading of a rule, or a corner that the models reach and that a testbench reaches only by design. Each is a case for a directed test.

Fetch, error walk and same-line lookup (pipeline model, rule 3 read as "from the next cycle"):

- Initial state: cache and miss registers empty.
- Ray A misses line L and allocates register M. Both beats of M return, the last with SLVERR. Ray B is picked with line L so that it is at S1 in the cycle of M's first delivery, to A.
- Expected: A ends with AXI_READ, M is freed, B does not match M and allocates a register of its own (or parks), and B completes. With the late CAM mask B is appended to a freed register and never completes.

Fetch, append meets the last delivery (pipeline model, review finding 2):

- Initial state: M fetching line L with one waiter A. Ray B looks up L at S1 before M's first delivery and matches M.
- The replay's first and only delivery to A is in the same cycle as B's append at S2.
- Expected: M stays busy, B is delivered in the next free S2 slot with L's data, then M is freed. Freeing M on A's delivery loses B.

Fetch, first delivery held by a stall:

- Initial state: ray A at S1 misses L and allocates M. A WINDOW end waits at S3 for the error port.
- The S3 stall lasts while both beats of M return and the walk of M starts, and M's first delivery is selected in the last stalled cycle.
- Expected: the delivery waits at S2 until the stall ends, L is installed with its line buffer in the cycle S2 goes, A gets L's data at S3, and M is freed.

Fetch, row read while a first delivery is held (pipeline model with three registers):

- Initial state: registers 0, 1 and 2 fetching lines K, L and M with one waiter each.
- K completes and is walked. L completes and becomes the pending walk with its row read into the other buffer. K's only delivery is selected, so L becomes the walk, and S2 is then refused for two cycles while M completes.
- Expected: M is not taken, and its row is not read, until K's delivery has left S2. K's ray gets K's data. Taking M as the pending walk in the stalled cycles puts M's row into K's buffer before K is installed, and K's way and ray get M's bytes.

Fetch, row read right behind a first delivery (pipeline model with three registers):

- Initial state: as above, without the stall.
- K's only delivery goes through S2 in the cycle after it is selected. M is taken as the pending walk in that cycle, and its row is read into K's buffer.
- Expected: the row of M lands at the edge after K's delivery has left S3, so K's ray gets K's data. A buffer written in the cycle of the read gives K's ray the bytes of M.

Fetch, record half pending while its line is installed (pipeline model with records, rule 15):

- Initial state: cache and miss registers empty. Line L is reached both as a node line and as an instance record (a corrupted scene).
- Ray A looks up L as a node line and allocates register 0. Ray B looks up the record in half 0 of L and allocates record register 1. Register 0 completes and its first delivery is offered while ray C, asking for the same record, is at S1 and is held.
- Expected: in the next cycle C hits L through the install and reads its half from the cache. Register 1 keeps B and delivers the record from its own read. No check fails. A check that a line is never both cached and pending, applied to record lookups, fails here.

Fetch, record delivery held while a third register is taken (pipeline model, four rays, records only, rule 17):

- Initial state: record registers 0, 1 and 2 for three different records, register 0 with two waiters and the others with one each.
- Register 0's walk delivers its first waiter. Register 1 becomes the pending walk with its row read. Register 0's second and last delivery is selected, register 1 becomes the walk, and S2 is then refused for a cycle with that delivery in it while register 2 completes.
- Expected: register 2 is not taken until the delivery has left S2, and the second waiter gets its own record. Holding the start only for first deliveries lets register 2's row land in register 0's buffer, and the second waiter gets another record.

Fetch, hit on the victim way (pipeline model, review finding 1):

- Initial state: one-way set holds line K. M holds line L with waiter A, queued for replay.
- Ray B looks up K at S1 in the cycle of M's first delivery.
- Expected: B misses and allocates a register for K. It receives K's data. Taking the tag hit gives B the bytes of L.

Fetch, lookup of the installing line (pipeline model, review finding 2):

- Initial state: M holds line L with waiters, first delivery at S2.
- Ray B looks up L at S1 in that cycle.
- Expected: B hits the new way and reads L at S2 in the next cycle. It is not appended to M.

Fetch, error beat before RLAST (message model, review finding 7):

- Initial state: M fetching L with one waiter.
- Beat 0 returns SLVERR, and beat 1 comes later with other bursts interleaved.
- Expected: M stays allocated until RLAST. Then its waiter ends with AXI_READ, nothing is installed, and M is freed. Freeing M at beat 0 lets beat 1 land in M's next burst.

Fetch, three read shapes of one line (message model with shapes, rule 18):

- Initial state: cache and miss registers empty.
- Ray A looks up half 0 of line L as a static record and allocates register 0, whose burst fills only its half of the row. Ray B looks up L as a motion record, ray C looks up L as a node line, and more rays of each shape follow while every burst is held.
- Expected: three reads of L are outstanding (one record half, two whole lines), each later ray joins the register of its own shape, and every ray gets the bytes its reference names. Letting B join register 0 hands B a row whose other half was never written.

Fetch, motion lookup of a line cached as a node line (pipeline model with shapes, rule 19):

- Initial state: cache and miss registers empty.
- Ray A looks up L as a motion record and allocates register 0, whose beats are held. Ray B looks up L as a node line and allocates register 1, which completes and installs L. Ray C looks up L as a motion record around and after that install.
- Expected: C hits the installed line (or the new way in the cycle of the install) and reads L from the cache, and A gets L from its own read. No check fails. A check that a line is never both cached and pending, applied to motion lookups, fails here.

Fetch, motion walk with a node register of the same line (pipeline model with shapes, rule 21):

- Initial state: register 0 fetching L as a motion record and register 1 fetching L as a node line, one waiter each.
- Register 0 completes first and walks.
- Expected: the motion walk installs nothing, register 1 installs L at its first delivery, and both rays get L. Installing at the motion walk leaves L cached while register 1 still takes waiters for it.

Fetch, error beat of a motion read (pipeline model with shapes, rule 20):

- Initial state: register M fetching L as a motion record with two waiters.
- Beat 0, 1, 2 or 3 returns SLVERR, and the other beats come later.
- Expected: M stays fetching until RLAST, then both waiters end with AXI_READ, and M is freed after its walk. Completing M at its first beat, as for a record half, hands the waiters columns that were never written.

Stack, refill before the B response:

- Initial state: empty stack.
- Push 2, push 2, pop, push 2 (depth 5, block 0 spilled, B outstanding). Pop three times to depth 2, so block 0 (depths 0 and 1) is off chip. Enter a BLAS. Return the B response late.
- Expected: the refill read of block 0 is issued only after the B response, and the BLAS exit continues with the entry pushed at depth 1. A read issued before the B response returns stale data and the continuation is wrong.

Stack, continuation armed before its refill issues:

- Initial state: as above, depth 2, block 0 off chip, its refill waiting for the spill's B response.
- BLAS entry, then BLAS pushes and pops, then the B response, then the refill lands.
- Expected: the continuation is captured from the landing, BLAS exit before that waits, and the TLAS entry at depth 0 is on chip after the landing.

Stack, push claims a half with a refill in flight:

- Initial state: TLAS entries at depths 0 to 5, with block 0 (depths 0 and 1) spilled and acknowledged. Pop twice, so the half of block 2 empties and a refill of block 0 starts into it.
- Push before the refill returns, then let it return OKAY, and in a second run with SLVERR.
- Expected: the refill data is dropped, the pushed entry survives, a later pop refills the block again and returns the right entries. The SLVERR is logged and does not end the ray. Without the drop the landing overwrites the pushed entry.

Stack, BLAS traffic next to the TLAS top:

- Initial state: TLAS depth 4 with every entry on chip.
- BLAS entry (continuation from depth 3, BLAS base 4), three BLAS pushes, three BLAS pops, BLAS exit, three TLAS pops.
- Expected: the first BLAS push spills block 0 (TLAS depths 0 and 1), the BLAS spills and refills only its own half, the TLAS entry at depth 2 is returned without a fill, depths 1 and 0 come back from a refill, and the continuation is the entry pushed at depth 3. Mapping BLAS blocks to their TLAS halves spills the TLAS top half. Starting the BLAS at the TLAS depth without rounding up puts it in the TLAS top half.

Stack, spill error while a pop waits:

- Initial state: BLAS mode, the BLAS half spilled and then emptied, a pop waiting for the spilled block.
- The spill's B response returns SLVERR.
- Expected: no fill is issued, the ray ends with AXI_WRITE at its next step, and the slot is freed after its outstanding responses.

Stack, seven pushes claim the refill half (xrt_stack_wide, with the refill drop checked at the first push of an operation only):

- Initial state: empty stack, full ring of 16.
- Push entries to depth 17 (block 0 is spilled when depth 16 claims half 0). Return the B response. Pop to depth 10, so half 0 empties and a refill of block 0 into half 0 starts. Block 1 holds depths 8 and 9.
- Push 7 (depths 10 to 16) before the refill returns, then let it return OKAY, and in a second run with SLVERR.
- Expected: depth 16 claims half 0 and the refill is dropped on arrival. The SLVERR is logged and does not end the ray. Pops return depths 16 to 0 in order, and block 0 is read again after half 0 empties. Without the drop the landing overwrites depth 16.

Stack, partial drop in a BLAS entered from an empty TLAS (xrt_stack_wide, with the mark set only when every push of an operation is dropped):

- Initial state: empty stack.
- Enter a BLAS with no continuation. Push to depth 250, then push 7.
- Expected: depths 250 to 255 are pushed and the seventh push is dropped. Pops return every pushed entry, and the BLAS exit with no continuation ends the ray with STACK_OVERFLOW.

Stack, mark across a BLAS (xrt_stack_wide, with the mark cleared at BLAS exit):

- Initial state: TLAS at depth 250.
- Push 7, so one push is dropped. Pop to a lower depth, enter a BLAS, leave it with the continuation, and pop to depth 0.
- Expected: the ray ends with STACK_OVERFLOW. Clearing the mark at the exit ends it with HIT or MISS.

Mutants
-------

Each model was run against these deliberate test mutants of its own rules, made in copies of the model file, at the size shown (regs3, records and records4 are the xrt_fetch_pipe sizes of those names, shapes is xrt_fetch_msg_shapes or xrt_fetch_pipe_shapes, wide is xrt_stack_wide). Each run fails with the error shown.

============== ======== ================================================= ============================================
model          size     change                                            failure
============== ======== ================================================= ============================================
xrt_fetch_msg  base     CAM matches a register while it is walked         line installed and pending at once
xrt_fetch_msg  base     error beat queues the register before RLAST       burst in flight for a register not fetching
xrt_fetch_msg  base     line buffer loaded while a hand-off reads it      ray gets data of another line
xrt_fetch_msg  base     a second register walks beside the first          ray gets data of another line
xrt_fetch_pipe base     S1 hit on the victim way is kept                  ray gets data of another line
xrt_fetch_pipe base     no hit on the installing line                     line installed and pending at once
xrt_fetch_pipe base     CAM matches walked registers                      line seen both in the tags and in a register
xrt_fetch_pipe base     no same-line hold at the first delivery           waiter appended after the first delivery
xrt_fetch_pipe base     last-waiter check ignores the same-cycle append   waiting ray on no list
xrt_fetch_pipe base     pending walk before the walk's row is read        read of an undefined line buffer
xrt_fetch_pipe regs3    one line buffer for the walk and the pending walk read of an undefined line buffer
xrt_fetch_pipe regs3    no start hold while a first delivery is refused   ray gets data of another line
xrt_fetch_pipe regs3    row read lands in the cycle of the read           ray gets data of another line
xrt_fetch_pipe records  CAM key without the half                          read of a record half never written
xrt_fetch_pipe records4 start held only for a refused first delivery      read of a record half never written
xrt_fetch_pipe records  both-places check on record lookups too           line seen both in the tags and in a register
xrt_fetch_msg  shapes   motion lookup joins a record-half register        read of a record half never written
xrt_fetch_msg  shapes   CAM key without the motion flag                   waiter of another read shape
xrt_fetch_msg  shapes   a motion walk installs its line                   line installed and pending at once
xrt_fetch_pipe shapes   motion lookup joins a record-half register        waiter of another read shape
xrt_fetch_pipe shapes   a motion walk installs its line                   line installed and pending at once
xrt_fetch_pipe shapes   motion burst complete after one beat              read of a column never written
xrt_fetch_pipe shapes   both-places check on motion lookups too           line seen both in the tags and in a register
xrt_stack      base     background refill ignores B responses             fill issued before a B response
xrt_stack      base     BLAS blocks use their TLAS halves                 BLAS entries outside the BLAS half
xrt_stack      base     no drop of a claimed refill                       fill landed on live entries
xrt_stack      base     BLAS base not rounded up                          BLAS half holds the TLAS top
xrt_stack      wide     only the first push of an operation claims        on-chip entry that is not live
xrt_stack      wide     refill drop checked at the first push only        fill landed on live entries
xrt_stack      wide     every push takes the half of the first            half holds a block that maps elsewhere
xrt_stack      wide     mark set only when every push is dropped          ending does not match the dropped pushes
xrt_stack      wide     mark cleared at BLAS exit                         ending does not match the dropped pushes
============== ======== ================================================= ============================================

A motion lookup that joins a node read gets the same 128 bytes, so data checks cannot catch the mutant whose CAM key leaves out the motion flag. The shape check (every waiter asked for its register's read shape) catches it, and rule 18 stands as a rule of the specification rather than of data. The motion lookup that joins a record-half register fails on data too, with the invariant removed.
