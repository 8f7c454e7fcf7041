Performance notes
=================

Throughput and the node cache
-----------------------------

The benchmark scene has 1,024 instances on a 32 x 32 grid over four shared
BLASes (two 80-triangle icospheres and two 48-triangle soups), with 341 TLAS
node lines and 512 record lines. The rays run between random points of the
scene box. Its parameters are in ``dv/tests/cases/bench.cfg``.

The node cache reads an instance record as its own 64-byte half (two beats
at base + record offset x 64), serves its waiters from the replay line buffer
and never installs it. A record is rarely looked up again before its line
would be evicted, so a whole-line read would carry 64 bytes that are never
used, and an installed record would evict node lines that are hit again. A
record lookup therefore misses unless its line is also cached as a node or
triangle line. Record deliveries steal a pick of the scheduler only after
four cycles, like any other replay. With deliveries that steal a pick at
once, the benchmark measured 0.795 visits per cycle.

The throughput target counts visits per cycle, counting node lines, triangle
lines and instance records, as VISIT_LIMIT counts them. Node visits a ray in
the tables below count node lines alone. On the release 1.4 RTL, bench makes
47.44 visits a ray, 35.90 of them node lines, at 17.55 rays per 1,000 cycles,
which is 0.832 visits a cycle and 0.63 node lines a cycle (``make test``,
case bench).

We measured the candidate policies in the cache model, ``xrt_cache_sim`` with
128 miss registers and a 100-cycle loop and the options in brackets.
``make bench`` runs the built one. Bottom TLAS nodes as the next victim gain
little in the model, and in the RTL they measured 0.789 against 0.795
without them, both with deliveries that steal a pick at once, so they are
not built.

.. list-table::
   :header-rows: 1

   * - candidate
     - hit rate
     - line reads
     - bytes a visit
     - visits per cycle (model)
   * - whole lines, records installed as most recent (default)
     - 69.91%
     - 58,476
     - 38.5
     - 0.743
   * - records installed as the next victim (``--inst=lru``)
     - 70.87%
     - 56,611
     - 37.3
     - 0.773
   * - records not installed, served from the line buffer (``--inst=none``)
     - 71.83%
     - 54,734
     - 36.1
     - 0.808
   * - records read as their 64-byte half and installed (``--inst-half``)
     - 66.88%
     - 64,367
     - 35.1
     - 0.779
   * - half read, not installed (``--inst=none --inst-half``), built
     - 70.41%
     - 57,505
     - 29.8
     - 0.855
   * - top 4 TLAS levels locked (``--pin=4``)
     - 71.35%
     - 55,675
     - 36.7
     - 0.785
   * - half read, not installed, bottom TLAS nodes as next victim (``--inst=none --inst-half --leaf=lru``)
     - 70.90%
     - 56,548
     - 29.2
     - 0.858


``make bench`` also splits the RTL's line reads by kind and cause, through a
monitor in the testbench. The table below was measured on release 1.3.

.. list-table::
   :header-rows: 1

   * - kind
     - lookups
     - hits
     - line reads
     - first reference
     - after eviction
     - other
     - bytes
   * - TLAS node
     - 71,784
     - 40,570
     - 18,702
     - 341
     - 18,361
     - 0
     - 2,393,856
   * - instance record (64-byte half)
     - 28,252
     - 0
     - 24,470
     - 512
     - 0
     - 23,958
     - 1,566,080
   * - BLAS node
     - 76,497
     - 64,745
     - 5,055
     - 93
     - 4,962
     - 0
     - 647,040
   * - triangle line
     - 20,767
     - 8,065
     - 8,670
     - 207
     - 8,463
     - 0
     - 1,109,760
   * - stack fill
     - 
     - 
     - 1
     - 
     - 
     - 
     - 32


No read follows a resume. The records' "other" reads are re-reads of records
that are never installed.

We ran the cache model on the wide build's traces before any RTL of the
format existed, with the built policy (``make bench``). Case ``bench_wide``
keeps the benchmark's instances, BLASes and rays and builds the TLAS and
every BLAS of wide nodes. Its TLAS is folded from a binary build into 147
wide nodes, against 341 FP32 nodes. Folded from the four-wide build (run by
hand) it has 273 wide nodes and gives 21.5 rays per 1,000 cycles in the
model. The RTL rows are from ``make test``, and their line reads from
``make bench``, which was not run on release 1.2.

.. list-table::
   :header-rows: 1

   * - build
     - node visits a ray
     - visits a ray
     - line reads a ray
     - bytes read a ray
     - hit rate
     - visits per cycle
     - rays per 1,000 cycles
   * - FP32 nodes (``bench``), cache model
     - 35.9
     - 47.4
     - 14.0
     - 1,414
     - 70.41%
     - 0.855
     - 18.0
   * - wide nodes (``bench_wide``), cache model
     - 25.7
     - 38.2
     - 8.9
     - 738
     - 76.69%
     - 0.903
     - 23.6
   * - FP32 nodes (``bench``), RTL release 1.1
     - 35.90
     - 47.44
     - 13.9
     - 1,395
     - model only
     - 0.855
     - 18.03
   * - wide nodes (``bench_wide``), RTL release 1.1
     - 25.73
     - 38.25
     - 9.0
     - 742
     - model only
     - 0.859
     - 22.47
   * - FP32 nodes (``bench``), RTL release 1.2
     - 35.90
     - 47.44
     - not run
     - 1,400
     - model only
     - 0.820
     - 17.30
   * - wide nodes (``bench_wide``), RTL release 1.2
     - 25.73
     - 38.25
     - not run
     - 743
     - model only
     - 0.858
     - 22.44
   * - FP32 nodes (``bench``), RTL release 1.3
     - 35.90
     - 47.44
     - 13.9
     - 1,396
     - model only
     - 0.833
     - 17.57
   * - wide nodes (``bench_wide``), RTL release 1.3
     - 25.73
     - 38.25
     - 9.0
     - 742
     - model only
     - 0.853
     - 22.30


In the cache model the wide build reads 4,654 TLAS node lines instead of 19,028, and the
half-line record reads become the largest part of its traffic. A wide visit
does the work of up to two FP32 visits, so we compare the builds by rays per
1,000 cycles, and the 0.8 visits per cycle target stays on the FP32
benchmark. Both builds run with the same 100-cycle loop. With four more
cycles for the deeper wide box pipe (``--loop=104``, run by hand) the wide
build still gives 23.6 rays per 1,000 cycles.

The motion build of the benchmark (``bench_motion``) keeps the benchmark's
instances, BLASes, rays and poses. Every instance is a motion record whose
M0 is the benchmark pose and whose M1 turns it by up to 60 degrees, scales
each axis by 0.7 to 1.4 and moves it by up to 0.6, and every ray has a
uniform random time. No instance is singular at any time. We ran the cache
model on its traces before the RTL of the motion record, with motion
records read as whole lines and merged only with lookups of the same read,
once not installed (the built policy) and once installed as most recent
(``--motion-install``, run by hand). Installing them evicts node lines that
are hit again, so motion records are not installed. The last row is the
RTL's, from ``make test``.

.. list-table::
   :header-rows: 1

   * - build
     - node visits a ray
     - visits a ray
     - line reads a ray
     - bytes read a ray
     - hit rate
     - visits per cycle
     - rays per 1,000 cycles
   * - motion records not installed, cache model (built)
     - 40.8
     - 54.9
     - 17.1
     - 2,190
     - 68.85%
     - 0.719
     - 13.1
   * - motion records installed, cache model
     - 40.8
     - 54.9
     - 19.4
     - 2,482
     - 64.70%
     - 0.636
     - 11.6
   * - motion records not installed, RTL
     - 40.84
     - 54.91
     - not run
     - 2,209
     - model only
     - 0.726
     - 13.22


The motion build reads 128 bytes for each record where the static build
reads 64, and its TLAS boxes hold every pose between the two ends, so a ray
makes more visits. It gives 13.22 rays per 1,000 cycles against 17.30 for
the static build. No target applies to it, and the 0.8 visits per cycle
target stays on the static benchmark.

Case ``bench_thin`` builds 256 instances of BLASes of thin strips, in bundles
of nearly parallel strips at random angles, with every BLAS node oriented,
and ``bench_thin_aabb`` builds the same triangles, topology and rays with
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

Ray coherence binning
---------------------

The binning study (test plan, section Binning study, ``make bin-study``)
ran the bin rule in the cache model on the benchmark rays and on the bounce
rays, in every mode, for CELL_EXP from -2 to 5, BIN_SKIP 0, 8 and 15 and
buffers of 256 and 512 entries. No binned setting read fewer lines a ray
than binning off on the bounce rays. We chose the setting that read least
there without costing the benchmark anything (MODE = CELL, CELL_EXP = 4,
BIN_SKIP = 15), which are the reset values, and kept 256 entries, because
512 read more on the bounce rays and saved at most 1.9% of the benchmark's
bytes.

The bounce warps reach the unit whole, and with binning off each warp takes
slots as one group of 32 and walks its patch's path together. A key by cell
puts the warps of several patches into one bin, turns then average about 24
rays, and a warp that is split across two turns reads its path again. The
octant key splits each warp by direction as well. Binning can only regroup
rays that arrive within about 256 requests of each other, and the bounce
rays already hit 92% of their lookups with binning off.

The RTL confirms the model for the lines read (``make test``):

.. list-table::
   :header-rows: 1

   * - case
     - rays per 1,000 cycles
     - lines read a ray
     - bytes read a ray
     - hit rate
   * - ``bench`` (binning at its reset values)
     - 17.55
     - 13.62
     - 1,363.3
     - 71.60%
   * - ``bench_off``
     - 17.62
     - 13.93
     - 1,398.7
     - 71.09%
   * - ``bench_bounce`` (binning at its reset values)
     - 33.81
     - 1.60
     - 163.7
     - 92.30%
   * - ``bench_bounce_off``
     - 33.51
     - 1.51
     - 155.0
     - 92.72%

The bounce rays read 6% more lines a ray with binning and still finish 0.9%
sooner, and their read bus stays far from full. The gain came with the
scheduler's epoch counting every ray that takes a slot. Before that most
turns straddled two age classes, and bench_bounce took 33.56 rays per 1,000
cycles against 33.89 with binning off (1.64 and 1.49 lines a ray). We did
not measure how the one class a turn now takes saves the time. On the benchmark binning reads 2.5% fewer bytes a ray
and still runs 0.4% slower (233,420 cycles against 232,476). Both stay
above the target of 0.8 visits a cycle (0.832 and 0.836).

The end of the binned run
~~~~~~~~~~~~~~~~~~~~~~~~~

Binning loses its time in the drain at the end of the run. While the unit is
full it runs faster than binning off. The figures of this section were
measured before the epoch count changed, when bench took 233,764 cycles
against 231,392 for bench_off, and the analysis was not repeated after it. We counted slot use, releases and the
times of every ray with a probe build by hand, not in the tree, whose cycle,
visit and read counts match the plain build of ``make test``. The probe
counts cycles from reset, so its cycle numbers run about 130 above the
testbench's count from the first request.

.. list-table::
   :header-rows: 1

   * - figure (probe, unless marked)
     - ``bench``
     - ``bench_off``
   * - mean slots in use in the fill, cycles 0 to 10,000
     - 247.6
     - 248.7
   * - turns in the fill
     - 94
     - 11
   * - mean slots in use while full, cycles 10,000 to 190,000
     - 255.7
     - 255.7
   * - visits per cycle while full
     - 0.922
     - 0.915
   * - rays released per 1,000 cycles while full
     - 19.57
     - 19.43
   * - bytes read per cycle while full
     - 26.48
     - 26.99
   * - last release from the buffer, cycle
     - 202,838
     - 203,435
   * - drain from the last release to the last response, cycles
     - 31,050
     - 28,087
   * - rays in slots 5,000, 10,000 and 20,000 cycles into the drain
     - 150, 67, 7
     - 169, 77, 11
   * - end of the run (``make test``), cycles
     - 233,764
     - 231,392

The binned run releases its last ray 597 cycles earlier and ends 2,372
cycles later. The end of ``bench`` is set by one ray of 124 visits, 60 of
them lookups that missed, which holds its slot for 31,523 cycles. It waits
16,300 cycles in bin 5 and takes its slot at cycle 202,367. With binning off
the same ray takes its slot 2,311 cycles earlier, holds it 383 cycles less
and ends 328 cycles before the last ray of that run.

Binning spreads the wait in the buffer. The mean wait from acceptance to
slot is the same (12,218 cycles binned, 12,262 off), but the 99th percentile
is 57,317 cycles against 15,747 and the maximum 66,762 against 17,244. The
last 256 releases of ``bench`` were accepted from cycle 140,240 on, those of
``bench_off`` from 177,108 on, so which long ray reaches a slot late is a
matter of the bin order. On this scene the bin order also tilts that chance.
The scene spans about 96 units in x and y, so cells of 16 units
(CELL_EXP = 4) give six cells an axis, and the key's two low bits put cells
0 and 4, and 1 and 5, into one value. The 8 bins that take four cells each
hold 1,712 of the 4,096 rays. Their cells include those at the scene's
edges, and their rays are longer (49.2 visits a ray against 46.2, and 7.0%
of them with 100 visits or more against 4.4%). With BIN_SKIP = 15 and 32
bins in use, 441 of the 492 turns go to an overdue bin (348 of 363 while the
unit is full), so the turns are shared almost evenly (17.1 a bin against
14.8) and these bins carry a backlog. Bin 5 held 35 of the 57 rays left in
the buffer at cycle 200,000, and the waits in the 8 bins average 15,162
cycles against 10,114 in the others.

We checked this on three more scene seeds (11, 12 and 13, case files copied
by hand) and at other cell sizes, with the probe build. Binning at the reset
values ran slower in each of the four seeds, and in each the ray that ended
the run came from one of the 8 large bins. At CELL_EXP = 3 and 5, where the
cells divide the scene nearly evenly, the end moves by up to 2.2% either
way.

.. list-table::
   :header-rows: 1

   * - seed, setting
     - cycles, binned
     - cycles, off
     - binned against off
     - drain, binned against off
     - visits per cycle while full, binned and off
   * - 2024 (``bench``), CELL_EXP 4
     - 233,764
     - 231,392
     - +1.03%
     - +2,963
     - 0.922, 0.915
   * - 11, CELL_EXP 4
     - 236,311
     - 236,189
     - +0.05%
     - +2,404
     - 0.924, 0.919
   * - 12, CELL_EXP 4
     - 237,754
     - 235,439
     - +0.98%
     - +2,243
     - 0.923, 0.921
   * - 13, CELL_EXP 4
     - 230,802
     - 228,400
     - +1.05%
     - +3,207
     - 0.921, 0.917
   * - 2024, CELL_EXP 3
     - 230,603
     - 231,392
     - -0.34%
     - -356
     - 0.920, 0.915
   * - 2024, CELL_EXP 5
     - 227,985
     - 231,392
     - -1.47%
     - -2,036
     - 0.924, 0.915
   * - 12, CELL_EXP 3
     - 240,593
     - 235,439
     - +2.19%
     - +4,921
     - 0.920, 0.921
   * - 12, CELL_EXP 5
     - 230,361
     - 235,439
     - -2.16%
     - -4,191
     - 0.926, 0.921

The cache model spreads the waits in the same way. Under the policy of
``make bin-study``, run by hand, bench waits at most 61,614 cycles at the
reset values against 17,980 with OFF. The rays column of ``make bin-study``
is taken over the whole run, drain included, and moves from 17.21 to 18.46
across the CELL rows of bench with 256 entries. On seeds 11 to 13, also run
by hand, binning at the reset values gave -5.7% to +3.2% against OFF. A
single model run therefore cannot resolve a difference of 1%.

The other candidates cost little or nothing:

- Bypass. Two rays take it in each case, both at the start, so its two
  cycles cost at most four (probe).
- Slots left empty at turn changes and epoch ends. A slot is free with rays
  waiting and no release in 92 cycles of ``bench`` and 11 of ``bench_off``,
  85 and 9 of them in the fill. Empty slot-cycles with rays waiting add up
  to 49,447 against 37,641, and the difference is what 46 cycles of the full
  unit would hold (probe).
- Rays of one bin contending for miss registers. Every miss register is busy
  in 8,258 cycles of ``bench`` against 11,174, and 2,288 lookups go to the
  overflow list against 3,054. Picks refused for a replay delivery are 8,190
  against 7,970 (``make test``, READS lines).
- Long and short rays in the age classes. The wait from ready to pick in
  the age classes has a median of 6 cycles in both cases, a 99th percentile
  of 1,222 against 1,217 and a maximum of 1,677 against 1,710 (``make
  test``, WAITS lines). Rays hold their slots 74 to 128 cycles less on
  average in ``bench`` than in ``bench_off``, whether they are released
  early, in the middle or in the last 13,000 cycles of releases (probe).
- Response back-pressure. Both cases hold ``resp_ready`` high, and no
  response waited (probe).

The slowdown is therefore a property of the benchmark's end rather than of
the binned throughput. A single run's cycle count moves by about 2% with the
order of the last releases, and on this scene the backlog of the large bins
makes that order more likely to hold a long ray back.
