Layout notes
============

The whole top has about 1,080,000 cells and 122 RAM macros by ``make synth``,
far past what one layout run takes, so we lay it out unit by unit at full size
from one configuration and one SDC in ``syn/``. Reduced sizes would not help,
because the box, triangle and transform pipes do not shrink with the
configuration. Every port has a maximum and a minimum delay. A path between
two units is checked by the two unit layouts that it crosses. Each connection
of ``xrt_top`` has a boundary time in ``syn/xrt.sdc``, by which the driving
unit must have its output at the port, so the driving unit's output delay and
the receiving unit's input delay add up to one period plus a 100 ps allowance
for the wire between units, and their minimum delays add up for hold. A
connection is split in half unless its driver takes it straight from a
register or one side's logic is long, and the SDC lists those. ``make synth``
times the whole flattened top once more, by the synthesis estimate.

Up to the clock tree the port delays refer to a virtual clock that takes the
latency of the unit's own tree. Once the tree is built they move to the
tree's own clock, counted from its earliest leaf for hold and its latest for
setup, so each corner times them with its own latency and the routed
netlists carry only the hold buffers that their paths need.

Hold is repaired to 10 ps above the check, which already takes a 20 ps
uncertainty. xrt_raystore repairs to 25 ps, and xrt_tri, xrt_xform and xrt_box
to 6 ps. Their delay lines hold thousands of hops of one register and one
inverter, which meet hold at BC by 5 to 10 ps, and a 10 ps margin padded each
of them (13,369, 10,527 and 30,177 hold buffers). Hold slack near the repair
target moved by at most 5.5 ps between the global route and the routed design.
The layout writes the hold paths at each corner before and after the repair at
the clock tree into the flow's reports, with a slack histogram, the skew and
data delay of the worst ends, and the ends under the margin by kind. The known
issues list the figures.

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - cells
     - hold buffers
     - macros
     - area, standard cells / core (um2)
     - router violations
     - netlist equal to RTL
   * - xrt_mem_port
     - 301.3 / 18.7
     - 404.2 / 11.8
     - 4,738
     - 1,005
     - 0
     - 566 / 1,779
     - 0
     - yes
   * - xrt_ctrl
     - 209.3 / 28.3
     - 311.2 / 14.6
     - 15,972
     - 11
     - 0
     - 2,286 / 4,248
     - 0
     - yes
   * - xrt_sched
     - 297.2 / 31.9
     - 662.9 / 13.6
     - 38,969
     - 179
     - 2
     - 4,640 + 562 macros / 9,899
     - 0
     - yes
   * - xrt_return
     - 241.2 / 34.5
     - 329.2 / 7.3
     - 25,789
     - 1,987
     - 8
     - 3,616 + 2,247 macros / 10,655
     - 0
     - yes
   * - xrt_trav
     - 162.6 / 37.7
     - 311.6 / 8.9
     - 42,110
     - 6,711
     - 26
     - 5,599 + 6,742 macros / 31,219
     - 0
     - yes
   * - xrt_intake
     - 237.9 / 18.8
     - 324.4 / 8.4
     - 79,647
     - 6,415
     - 12
     - 11,304 + 3,371 macros / 27,082
     - 0
     - yes
   * - xrt_raystore
     - 258.2 / 38.7
     - 331.4 / 7.2
     - 11,448
     - 3,129
     - 42
     - 1,446 + 11,798 macros / 48,589
     - 0
     - yes
   * - xrt_box
     - 293.4 / 20.9
     - 1137.6 / 4.3
     - 346,708
     - 11,921
     - 0
     - 48,318 / 91,217
     - 0
     - yes
   * - xrt_stack
     - 230.5 / 30.1
     - 318.1 / 9.9
     - 110,025
     - 1,198
     - 20
     - 15,175 + 5,618 macros / 38,763
     - 0
     - yes
   * - xrt_fetch
     - 125.7 / 21.3
     - 183.8 / 13.4
     - 137,173
     - 3,824
     - 12
     - 19,102 + 23,621 macros / 112,743
     - 0
     - yes
   * - xrt_xform
     - 173.3 / 15.1
     - 887.8 / 5.2
     - 204,944
     - 5,579
     - 0
     - 28,002 / 52,943
     - 0
     - yes
   * - xrt_tri
     - 184.5 / 26.2
     - 1127.9 / 5.3
     - 196,865
     - 6,110
     - 0
     - 27,500 / 52,089
     - 0
     - yes


Every figure is from ``make pnr-unit PNR_UNIT=unit``, and ``make pnr`` runs
all twelve. Six units were laid out on the release 1.4 RTL: xrt_intake (bin
buffer in 12 fakeregfile_128x64 tiles), xrt_ctrl (bin registers and
counters, VERSION), xrt_box (one XF adder for the nearest and directed sums,
hold repaired to 6 ps), xrt_tri, whose testers take that adder at nearest
rounding, and xrt_sched and xrt_trav, where the age epoch counts every ray
that takes a slot. The triangle layout came out cell for cell as on release
1.3, with the same slacks, as expected from logic that the merge left as it
was. The worst scheduler path, from pick_ready into the express order's
count, lies outside the changed logic and has 77 ps less setup slack than in
the release 1.3 layout. After the intake layout, the bin buffer and intake
took one free-entry allocator module and the control unit a claim width from
the package. eqy proved the new text of xrt_bin, xrt_intake and xrt_ctrl
equal to the laid-out text at their default sizes, the intake from its reset
state, so those layouts stand. xrt_fetch keeps its layout of the release 1.3
RTL (box result FIFO of 52 entries and the ray direction to the box pipe),
which ran before a last change of the assertions of four FP blocks of the
box pipe that synthesis does not read. xrt_raystore, xrt_return, xrt_stack
and xrt_xform keep their release 1.2 layouts and xrt_mem_port its release
1.0 layout, because neither their RTL nor the types and sizes they use
changed since. Cell counts are those of the routed netlist, hold buffers
included, and no pin of any unit is past its maximum slew, capacitance or
fanout. The BC figures are the same when each routed unit is timed on the
kit's own FF files. The equivalence checker compares each routed netlist
with its RTL from one reset cycle, with every read of the reference defined
and the RAM macros compared at their pins.

The register files and RAM tiles have every signal pin on one vertical edge,
on M4, with the macro's own supply pins 24 nm inside. Placed by the macro
placer they sit 1 to 3 um apart, and the router fails at those pins (4,965
violations on xrt_raystore). A script in ``syn/`` therefore places them in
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
