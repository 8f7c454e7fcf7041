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

Every input port is driven by a BUFx4 whose own input sees a 135 ps edge, and
every output port carries, for each receiving unit, 200 um of signal wire
(0.173 fF/um) and a BUFx4 input pin (0.51 fF) for each receiving port. A route
is taken to end at a repeater in front of each receiving unit, and 200 um is
one unit pitch of a top whose area is the sum of the unit cores (694 um wide
for twelve units). An output to one unit thus carries 35.1 fF, and each bit of
the register outputs of xrt_ctrl, which reach nine ports of five units,
carries 177.6 fF. The 135 ps edge is that of a BUFx4 driving one route at the
slow corner. Drive and load apply to setup and to the slew and capacitance
limits only. A real route can be far shorter than the estimate, so hold is
timed with unloaded outputs and ideal inputs, as the port budgets assume.
Ports also take the kit's slew limit of 320 ps, because an output's edge is
the next unit's input edge. The BC timing on the kit's own FF files reads the
driving cell by name, because the constraints that the layout writes name it
in the WC library.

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
     - 315.5 / 22.1
     - 384.3 / 10.4
     - 4,688
     - 832
     - 0
     - 571 / 1,781
     - 0
     - yes
   * - xrt_ctrl
     - 101.4 / 27.1
     - 258.3 / 15.0
     - 16,259
     - 5
     - 0
     - 2,334 / 4,280
     - 0
     - yes
   * - xrt_sched
     - 379.4 / 27.4
     - 699.6 / 14.4
     - 39,356
     - 105
     - 2
     - 4,669 + 562 macros / 9,905
     - 0
     - yes
   * - xrt_return
     - 187.7 / 28.9
     - 299.4 / 13.4
     - 26,282
     - 2,258
     - 8
     - 3,657 + 2,247 macros / 10,660
     - 0
     - yes
   * - xrt_trav
     - 168.1 / 34.8
     - 297.1 / 8.7
     - 40,814
     - 5,404
     - 26
     - 5,555 + 6,742 macros / 31,219
     - 0
     - yes
   * - xrt_intake
     - 207.7 / 34.7
     - 310.8 / 8.2
     - 78,144
     - 3,125
     - 12
     - 11,221 + 3,371 macros / 27,269
     - 0
     - yes
   * - xrt_raystore
     - 181.9 / 71.0
     - 297.6 / 13.5
     - 15,863
     - 6,264
     - 42
     - 1,803 + 11,798 macros / 48,600
     - 0
     - yes
   * - xrt_box
     - 273.8 / 7.6
     - 1101.0 / 4.1
     - 347,663
     - 11,926
     - 0
     - 48,309 / 91,380
     - 0
     - yes
   * - xrt_stack
     - 143.1 / 24.0
     - 282.2 / 9.5
     - 112,434
     - 1,502
     - 20
     - 15,273 + 5,618 macros / 38,806
     - 0
     - yes
   * - xrt_fetch
     - 87.8 / 25.6
     - 168.5 / 13.9
     - 140,211
     - 2,067
     - 12
     - 19,250 + 23,621 macros / 112,743
     - 0
     - yes
   * - xrt_xform
     - 270.4 / 18.1
     - 920.7 / 5.6
     - 206,135
     - 6,130
     - 0
     - 28,078 / 52,993
     - 0
     - yes
   * - xrt_tri
     - 210.3 / 18.6
     - 1100.6 / 5.2
     - 197,283
     - 5,965
     - 0
     - 27,493 / 52,102
     - 0
     - yes


Every figure is from ``make pnr-unit PNR_UNIT=unit``, and ``make pnr`` runs
all twelve. Every unit was laid out on the release 1.4 RTL with the visit fix
of traversal control and the port drive and load above, each in 1 to 11
minutes with its equivalence check. Cell counts are those of the routed
netlist, hold buffers included, and no pin of any unit is past its maximum
slew, capacitance or fanout. The BC figures are the same when each routed unit
is timed on the kit's own FF files. The equivalence checker compares each
routed netlist with its RTL from one reset cycle, with every read of the
reference defined and the RAM macros compared at their pins.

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
