Exuma-RTU interface specification
=================================

Exuma-RTU walks a two-level bounding volume hierarchy for rays sent by a
shader. Rays arrive on a request stream, the unit reads nodes, triangles and
instance records through an AXI4 master, and every accepted ray leaves exactly
one final response on the response stream. Non-opaque triangles and
procedural primitives are handed back to the shader as candidates, and the
shader answers each one on the resume stream. Software sets the memory window
and reads the error log through APB4.

This document is the reference for verification. Everything that can be seen
at the ports and registers is stated here, including the order of every
floating-point operation, so a reference model written from it matches the
hardware bit for bit.

Clock and reset
---------------

The unit has one clock (``clk``, 384 MHz) and one active-low asynchronous
reset (``rst_n``). ``rst_n`` may be asserted at any time, but it must be
released synchronously to ``clk``, within the input budget of the
constraints. While ``rst_n`` is low every valid and ready output and
``PREADY`` are low, so no port accepts a transfer during reset. At the first
rising edge with ``rst_n`` high the ready outputs rise: a transfer presented
in the first cycle after reset is accepted at the next edge. ``PSLVERR`` is
low and ``PRDATA`` is zero from reset until the first APB transfer completes.
No structure needs an initialization sweep.

A reset abandons every transaction in flight. The AXI4 slave must be reset
together with the unit, because responses to abandoned reads and writes would
otherwise arrive at a unit that has no record of them. Registers return to
their reset values, the error log is emptied, the bin buffer is empty and
every slot is free.

Ports
-----

The top level is ``xrt_top``. Its parameter ``CFG`` is one ``xrt_cfg_t``
configuration struct, and every payload is a type parameter whose default is
the struct of the same name in ``xrt_pkg``. The sizes in this document are
those of the default ``CFG``, the only configuration supported for
``xrt_top``. ``XRT_CFG_SMALL`` in ``xrt_pkg`` serves unit tests alone.

========================  ======  ===========  ===================================
Port group                Dir     Protocol     Payload
========================  ======  ===========  ===================================
``ray_*``                 in      valid/ready  ``ray_req_t``
``resume_*``              in      valid/ready  ``resume_t``
``resp_*``                out     valid/ready  ``resp_t``
``axi_req``, ``axi_rsp``  out/in  AXI4         ``axi_req_t``, ``axi_rsp_t``
``apb_req``, ``apb_rsp``  in/out  APB4         ``apb_req_t``, ``apb_rsp_t``
``irq``                   out     level        error log not empty, enabled
========================  ======  ===========  ===================================

A transfer happens on a rising edge where valid and ready are both high. A
valid output stays high with a stable payload until it is accepted. The unit
never waits for ``resp_ready`` before it accepts a resume command, because
resume commands have their own stream.

Ray request
~~~~~~~~~~~

=============  ======  ==================================================
Field          Bits    Meaning
=============  ======  ==================================================
``origin``     3x32    FP32 x, y, z (element 0 is x)
``dir``        3x32    FP32 direction, need not be normalized
``tmin``       32      FP32 start of the interval
``tmax``       32      FP32 end of the interval
``ray_time``   32      FP32 time of the ray in the frame, 0 to 1, at which
                       motion instances are interpolated
``flags``      16      ray flags
``mask``       8       instance inclusion mask
``tlas_root``  32      child reference of the root of the walk, a node of
                       either format (see Child reference)
``tag``        16      returned unchanged in the final response
=============  ======  ==================================================

Ray flags:

===  ==========================  ==================================================
Bit  Name                        Effect
===  ==========================  ==================================================
0    FORCE_OPAQUE                every triangle is opaque
1    FORCE_NON_OPAQUE            every triangle is non-opaque
2    TERMINATE_ON_FIRST_HIT      the ray ends at its first committed hit
3    CULL_BACK_FACING            back-facing triangles are missed
4    CULL_FRONT_FACING           front-facing triangles are missed
5    CULL_OPAQUE                 opaque triangles are missed
6    CULL_NON_OPAQUE             non-opaque triangles are missed
7    SKIP_TRIANGLES              triangle leaves are never visited
8    SKIP_PROCEDURAL             procedural leaves are never visited
===  ==========================  ==================================================

Bits 15:9 are reserved and must be zero. A ray with a reserved bit set, with
more than one of bits 0, 1, 5 and 6, with bits 3 and 4 both set, with bits 7
and 8 both set, or with bit 7 together with bit 3 or 4 is retired with
BAD_FLAGS.

The opacity of a triangle is decided in this order, each step overriding
the one before: the triangle's own opaque bit, the instance's force flags
(FORCE_OPAQUE wins when an instance sets both), and the ray's force flags.
The cull flags then act on the final opacity.

Resume command
~~~~~~~~~~~~~~

==========  =====  ====================================================
Field       Bits   Meaning
==========  =====  ====================================================
``handle``  12     slot (11:4) and candidate sequence number (3:0)
``cmd``     2      0 accept, 1 ignore, 2 end (3 is treated as ignore)
``t``       32     FP32 hit distance, used by a procedural accept only
==========  =====  ====================================================

Response
~~~~~~~~

==========  =====  ==============================================================
Field       Bits   Meaning
==========  =====  ==============================================================
``kind``    1      0 final response, 1 candidate
``tag``     16     the ray's tag
``handle``  12     slot and sequence number (a candidate's handle is what a resume
                   must quote; in a final response it is informational, and it is
                   zero for a ray retired at intake)
``status``  5      status code, see below
``hit``     1      the hit fields are valid
``fields``  see    ``t``, ``u``, ``v``, ``prim_id``, ``prim_kind``, ``front_face``,
                   ``inst_valid``, ``inst_id`` (30 bits), ``user_id`` (24 bits)
==========  =====  ==============================================================

A candidate has status 0. A final response with status HIT carries the
closest committed hit. Every other final response has ``hit`` = 0 and all
fields zero. A candidate has
``hit`` = 1. A triangle candidate carries its own t, u, v, primitive ID and
facing. A procedural candidate carries ``prim_kind`` = 1, ``prim_id`` = the
primitive index from the reference (bits 29:0), ``t`` = the ray's current
closest distance (the committed hit's t, or tmax), and zero u, v and facing.
``inst_valid``, ``inst_id`` and ``user_id`` describe the instance the hit or
candidate was found under, and are zero for a hit reached without an
instance.

Status codes
~~~~~~~~~~~~

====  ================  ========================================================
Code  Name              Cause
====  ================  ========================================================
0     HIT               the ray ended with a committed hit
1     MISS              the ray ended without a hit
2     BAD_ORIGIN        an origin component is NaN or infinite
3     BAD_DIRECTION     a direction component is NaN or infinite
4     ZERO_DIRECTION    every direction component is zero
5     BAD_INTERVAL      tmin or tmax NaN, tmin < 0, tmin > tmax, or tmin = +inf
6     BAD_FLAGS         reserved or contradictory ray flags
7     MASK_ZERO         ray mask is zero (no hit is possible)
8     VISIT_LIMIT       the next node visit would exceed VISIT_LIMIT
9     WINDOW            a node, leaf or record line, or a spill block, lies outside the window
10    NESTED_INSTANCE   an instance reference was reached below an instance
11    AXI_READ          an error response on a line the ray was waiting for
12    AXI_WRITE         an error response on a spill write of the ray
13    STACK_OVERFLOW    the ray dropped a push at its stack limit, see Stack limit
14    BAD_MATRIX        logged only: an instance was rejected by the matrix check
15    BAD_RESUME        logged only: a resume command for no waiting candidate
16    BAD_TIME          ``ray_time`` is NaN, below 0 or above 1
====  ================  ========================================================

Codes 2 to 7 and 16 are decided at intake, in the order BAD_ORIGIN,
BAD_DIRECTION, ZERO_DIRECTION, BAD_INTERVAL, BAD_FLAGS, BAD_TIME,
MASK_ZERO, and the first that applies retires the ray at once without
taking a slot. Infinite times are above 1 or below 0 and are retired, and a
time of -0 is accepted. Codes 8 to 13 end a ray that was
accepted; the other rays are never affected. A ray that ends with an error
code has no hit fields, even if it had committed one.

AXI4 master
~~~~~~~~~~~

The data bus is 256 bits, addresses are 48 bits and IDs are 8 bits.

==================  ======  ======  ====  =====  =============================
Transfer            ID      Length  Size  Burst  Address
==================  ======  ======  ====  =====  =============================
node line read      0-127   4       32 B  INCR   base + line x 128
record half read    0-127   2       32 B  INCR   base + record offset x 64
motion record read  0-127   4       32 B  INCR   base + line x 128
stack fill read     0x80    1       32 B  INCR   spill base + slot x 1024 + block x 32
stack spill write   0x00    1       32 B  INCR   spill base + slot x 1024 + block x 32
==================  ======  ======  ====  =====  =============================

``ARCACHE`` and ``AWCACHE`` are 0011, the protection bits are 000, ``WSTRB``
is all ones and ``WLAST`` is set. The record offset is bits 28:0 of a
static instance reference, and the line of a motion record is bits 28:0 of
a motion instance reference. A node or record read's ID is the miss register that
owns it. At most 128 node and record reads are outstanding, and an ID is not
reused until the last beat of its previous burst has arrived. Beats of different
bursts may arrive interleaved and in any order between IDs. Fill reads and
spill writes use one ID each, so their responses return in issue order.
``RREADY`` and ``BREADY`` are high whenever the unit is out of reset.

Every address the unit issues lies in the window, with the whole transfer
inside it. An ``RRESP`` or ``BRESP`` other than OKAY is an error. An error on
any beat of a node read ends every ray waiting for that line with AXI_READ,
and nothing of that line is cached. An error on any beat of a record read of
either kind ends every ray waiting for that record with AXI_READ. In both
cases the waiters end after the last beat of the burst has arrived.

Instance records of both kinds are never cached. Rays that miss on one
record while its read is outstanding share that read, and a ray that looks
up the record after the deliveries of that read have started issues a new
read. A static record is read as its 64-byte half of the line and a motion
record as its whole line. Only lookups of the same kind and the same bytes
share a read: a motion record lookup never joins a read of a record half or
of a node or triangle line, and no other lookup joins a motion record read.
A record lookup of either kind compares the cache tags all the same, so a
line that is cached because it was also reached as a node or triangle line
serves the record from the cache, even while a record read of the same line
is outstanding. A record lookup that misses counts in PERF_CACHE_MISSES.

An error on a spill write ends its ray with AXI_WRITE at the ray's next
step, or is only logged if the ray has already ended. AW and W of one spill
are presented independently, and neither waits for the other's ready.

Memory formats
--------------

All structures are little-endian and live in one window
[``WINDOW_BASE``, ``WINDOW_LIMIT``) of the AXI address space. Offsets count
from the window base.

Child reference
~~~~~~~~~~~~~~~

A child reference is 32 bits with its type in bits 31:30.

====  ===============  ==========================================  ==============================
Type  Name             Bits 29:0                                   Memory
====  ===============  ==========================================  ==============================
0     internal node    format in 29 (0 FP32 node, 1 wide node),    one line
                       offset in 128-byte units in 28:0
1     triangle leaf    count - 1 in 29:28, offset in 128-byte      ceil(count / 2) lines, two
                       units in 27:0                               triangles each
2     procedural leaf  primitive index                             none
3     instance leaf    kind in 29 (0 static record, 1 motion       half a line (static) or one
                       record), offset in 28:0, in 64-byte units   line (motion)
                       for a static record and in 128-byte units
                       for a motion record
====  ===============  ==========================================  ==============================

An internal node comes in two formats. The FP32 node holds four children
with FP32 bounds, and the wide node holds eight children whose bounds are
quantized to 8 bits against a grid of the node's own. Bit 29 of a type 0
reference selects the format, and it keeps its release 1.0 meaning in the
other types. The format travels with the reference wherever a reference is
held: ``tlas_root`` in the ray request, the BLAS root in an instance record,
a child of a node of either format, a stack entry (on chip or in a spill
block) and the continuation. No register selects it. A hierarchy may mix
the formats at any level, so the TLAS root and every BLAS root can be of
either format, and a node of either format can have children of both.

A line is legal only when its 128 bytes lie inside the window, that is when
its line number (the offset in 128-byte units, which is bits 28:0 for a node
of either format and for a motion record, plus the line index within a
triangle leaf, or bits 28:0 divided by two for a static record) is below
(``WINDOW_LIMIT`` - ``WINDOW_BASE``) / 128. A reference to a line outside the
window ends the ray with WINDOW when it is visited, and no read is issued.
The line number is also the one that the AXI address and the error log
carry.

Format change from release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.0 (VERSION 0x00010000) reads bits 29:0 of a type 0 reference as
the offset. From release 1.1 (VERSION 0x00010001) an FP32 node reference
whose offset is 2^29 lines (64 GB) or more decodes as a wide node at the
offset modulo 2^29. For example, an FP32 node at line 0x2800_0000 (80 GB)
is read as a wide node at line 0x0800_0000 (16 GB), an unrelated line that
can lie inside the window. The unit does not detect such a reference, so a
hierarchy written for release 1.0 must keep its nodes below 64 GB from the
window base. Every other reference reads as before.

Format change from release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.1 (VERSION 0x00010001) reads bits 29:0 of an instance reference
as the record offset in 64-byte units. From release 1.2 (VERSION
0x00010002) bit 29 selects the record kind, so a static record reference
whose offset is 2^29 units (32 GB) or more decodes as a motion record at
line offset modulo 2^29. For example, a static record at offset
0x2000_0010 (32 GB + 1 KB) is read as the motion record of line 0x10, an
unrelated line that can lie inside the window. The unit does not detect
such a reference, so a hierarchy written for release 1.1 must keep its
instance records below 32 GB from the window base. Every other reference
reads as before.

Format change from release 1.2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.2 (VERSION 0x00010002) ignores bytes 96-127 of a wide node. From
release 1.3 (VERSION 0x00010003) bit 0 of byte 114 marks the node as
oriented, and bytes 96-113 then hold its rotation. For example, a release
1.2 wide node whose byte 114 holds 0x01 and whose bytes 96-113 are zero is
read as oriented with R = 0, so every child whose planes on all three axes
contain the rotated origin 0 is entered by every ray, and every other child
by none. The unit does not detect such a node, so a hierarchy written for
release 1.2 must keep bit 0 of byte 114 clear in its wide nodes. Every
other byte reads as before.

FP32 node (128 bytes)
~~~~~~~~~~~~~~~~~~~~~

=======  ============================  =========================
Bytes    Content                       Type
=======  ============================  =========================
0-15     lo x of children 0-3          FP32 x 4
16-31    lo y of children 0-3          FP32 x 4
32-47    lo z of children 0-3          FP32 x 4
48-63    hi x of children 0-3          FP32 x 4
64-79    hi y of children 0-3          FP32 x 4
80-95    hi z of children 0-3          FP32 x 4
96-111   references of children 0-3    32-bit x 4
112-127  reserved, ignored
=======  ============================  =========================

An unused child has lo = +inf and hi = -inf on every axis, which the box test
never enters. Its reference is never read.

Wide node (128 bytes)
~~~~~~~~~~~~~~~~~~~~~

=======  ============================  ====================================
Bytes    Content                       Type
=======  ============================  ====================================
0-11     grid origin x, y, z           FP32 x 3
12-14    exponents ex, ey, ez          signed 8-bit x 3 (two's complement)
15       valid mask                    8 bits, bit i for child i
16-23    qlo x of children 0-7         unsigned 8-bit x 8
24-31    qlo y of children 0-7         unsigned 8-bit x 8
32-39    qlo z of children 0-7         unsigned 8-bit x 8
40-47    qhi x of children 0-7         unsigned 8-bit x 8
48-55    qhi y of children 0-7         unsigned 8-bit x 8
56-63    qhi z of children 0-7         unsigned 8-bit x 8
64-95    references of children 0-7    32-bit x 8
96-113   rotation R, r00 to r22        signed 16-bit x 9, 14 fraction bits
114      flags                         bit 0 oriented, bits 7:1 reserved
115-127  reserved, ignored
=======  ============================  ====================================

Byte 16 + 8p + i holds plane p of child i, with the planes numbered 0 to 5
in the order qlo x, qlo y, qlo z, qhi x, qhi y, qhi z. The reference of
child i is at bytes 64 + 4i to 67 + 4i. With e[a] the exponent of axis a,
child i covers on that axis the real interval
[origin[a] + qlo[a][i] x 2^e[a], origin[a] + qhi[a][i] x 2^e[a]], which we
call its exact box. Dequantization gives the planes that the box
test uses.

A wide node with bit 0 of byte 114 set is oriented. Its rotation R is held
row-major at bytes 96 + 2k to 97 + 2k for entry k = 3a + j (row a, column
j), each a little-endian two's complement integer m that stands for
m / 16384, so an entry lies in [-2, 2) (0x8000 is -2 and 0x7FFF is
2 - 2^-14). Child i of an oriented node holds the points x with
lo <= (R x)[a] <= hi on each axis a, where lo and hi are the child's
planes on axis a, so its box is a box in the frame that R defines. Every
R is legal. An R that is not orthonormal, or is singular or zero, defines
a parallelepiped or a degenerate slab, and the box test takes it as
written. Bits 7:1 of byte 114 and the rotation bytes of a node with bit 0
clear are ignored. An FP32 node is never oriented.

Triangle line (128 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~

A triangle leaf of n triangles occupies ceil(n / 2) consecutive lines.
Triangle 2k + i of the leaf is slot i (bytes 64i to 64i + 63) of line k.
A slot past the leaf's count is ignored.

======  =====================  ===================================
Bytes   Content                Type
======  =====================  ===================================
0-11    vertex 0 x, y, z       FP32 x 3
12-23   vertex 1               FP32 x 3
24-35   vertex 2               FP32 x 3
36-39   primitive ID           32-bit, returned in hits
40-43   geometry flags         bit 0 opaque, other bits ignored
44-63   reserved, ignored
======  =====================  ===================================

Instance record (64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ========================  ============================================
Bytes   Content                   Type
======  ========================  ============================================
0-47    object-from-world matrix  FP32 x 12, row-major 3x4 (m00 m01 m02 m03 m10 ...)
48-51   BLAS root                 child reference, a node of either format
52      instance mask             8 bits
53      instance flags            bit 0 force opaque, bit 1 force non-opaque,
                                  bit 2 disable culling, bit 3 flip facing
54-55   reserved, ignored
56-58   user ID                   24 bits
59-63   reserved, ignored
======  ========================  ============================================

The instance index reported in hits and logged with BAD_MATRIX
(``inst_id``) is the record's offset from the window base in 64-byte units
for both kinds: bits 28:0 of a static reference, and twice bits 28:0 of a
motion reference.

Motion record (128 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~

A motion record is an instance that moves during the frame. It occupies one
whole line and holds the matrix at time 0 (M0) and at time 1 (M1).

=======  ========================  ============================================
Bytes    Content                   Type
=======  ========================  ============================================
0-63     a static record, with     as Instance record: M0 in bytes 0-47, then
         its matrix as M0          BLAS root, mask, flags and user ID
64-111   M1                        FP32 x 12, row-major 3x4, as M0
112-127  reserved, ignored
=======  ========================  ============================================

A motion reference and a static reference may name the same bytes. Each is
read as its own kind. A motion reference to the line of a static record
reads the next 64 bytes as M1. A static reference to the lower half of a
motion record reads it as a static record with M0, and a static reference
to the upper half reads bytes 64-127 as a static record, so M1 is its
matrix and bytes 112-127 are its BLAS root, mask, flags and user ID. Bytes
112-127 are ignored only by a motion reference.

Well-formed scenes
~~~~~~~~~~~~~~~~~~

The box of a child in a node bounds what the child can reach, and the unit
relies on it only for which rays find which hits. A scene is well formed
when every child box contains the boxes of its own children, the triangles
of its leaves and, for an instance, the BLAS root's box taken to world
space. A child box of an oriented node is a box in the node's frame, so it
must contain R x for every point x of those, with the stored R. For a static instance that is the box of M^-1 applied to the root
box. For a motion instance it is the box of M(t)^-1 applied to the root box
for every time t in [0, 1], where M(t) = (1 - t) M0 + t M1 in exact
arithmetic, and the box must be unbounded when the determinant of M(t) is
zero for some t in [0, 1]. The unit interpolates and transforms in FP32,
so a scene builder keeps a small relative margin around that box, as it
does for a static instance. Under an FP32 node an unbounded box has
infinite bounds. Under a wide node, whose planes are always finite, the
widest box of the format serves (origin -(2 - 2^-23) x 2^127 and exponent
127 on each axis, qlo 0 and qhi 255), because it covers every finite
coordinate. The end poses alone are not enough,
because M(t)^-1 is not the blend of M0^-1 and M1^-1. For example, with
M0 = I and M1 a turn of 90 degrees about z, object point (1, 0, 0) is at
world (1, 0, 0) at time 0 and (0, -1, 0) at time 1, but at world
(1.2, -0.4, 0) at time 0.25.

A scene that is not well formed is still walked exactly as written, node by
node, and the results follow from the steps of Traversal. Nothing in it is
an error.

Spill block
~~~~~~~~~~~

A ray's stack entries that do not fit on chip are written to memory in blocks
of eight. Entry ``8 x block + i`` (counting from the bottom of the stack) is
the 32-bit child reference at bytes ``4i`` to ``4i + 3`` of block ``block``,
at spill base + slot x 1024 + block x 32. Each slot owns 1 KB, so a stack
holds at most 256 entries.

AXI beat b of a line carries bytes 32b to 32b + 31, and byte k of a beat is
data bits 8k + 7 to 8k.

Arithmetic
----------

Number formats
~~~~~~~~~~~~~~

FP32 arithmetic is IEEE 754 binary32 with round to nearest even and gradual
underflow, as C float computes it in the default floating-point environment
with contraction off. Every NaN result is the quiet NaN 0x7FC00000. There is
no fused multiply-add.

The extended format (XF) has a sign, a 10-bit exponent with bias 511 and a
24-bit significand with a hidden bit (23 stored fraction bits). Exponent 0 is
zero and exponent 1023 is infinity or NaN. XF has no subnormals. Results are
rounded to nearest even to 24 bits. A rounded magnitude of 2^512 or more
becomes infinity, and a rounded magnitude below 2^-510 becomes a zero of the
result's sign. Every NaN result is the quiet NaN. Conversion from FP32 to XF
is exact for every FP32 value, subnormals included. An exact cancellation in
an XF sum gives +0, as in IEEE arithmetic, except in the directed sums of an
oriented node, which state their own zeros. Conversion from XF to
FP32 rounds to nearest even with FP32's subnormals and overflow.

We write ``+``, ``-`` and ``x`` for FP32 operations, ``X(a)`` for the exact
conversion to XF, ``x+``, ``x-`` and ``xx`` for XF operations, ``F(a)`` for the
conversion of an XF value to FP32, ``rcpx(a)`` for 1/a of an FP32 value
correctly rounded to XF, and ``rcpf(a)`` for the same rounded to FP32.
Reciprocals of ±0 are ±infinity and reciprocals of ±infinity are ±0.
Comparisons are IEEE comparisons: -0 equals +0 and any comparison with a NaN
is false. Parentheses give the order of evaluation.

Per-ray constants
~~~~~~~~~~~~~~~~~

At intake, for the world ray, and in the transform, for the object ray:

1. ``r[i] = rcpx(d[i])`` for i = 0, 1, 2.
2. ``kz`` is the axis of largest ``|d[i]|``, the lowest index on ties.
   ``kx = (kz + 1) mod 3`` and ``ky = (kx + 1) mod 3``. If the sign bit of
   ``d[kz]`` is set, ``kx`` and ``ky`` are swapped.
3. ``Sx = F(X(d[kx]) xx r[kz])``, ``Sy = F(X(d[ky]) xx r[kz])`` and
   ``Sz = r[kz]``, which stays in XF.

The shear uses the extended reciprocal so that a ray with a tiny direction
component (for example d = (0, 0, 2^-130), whose FP32 reciprocal overflows)
still has finite shear constants.

Dequantization
~~~~~~~~~~~~~~

The box test works on planes in XF. The planes of an FP32 node are
``X(lo[a])`` and ``X(hi[a])`` of its bounds, which are exact. The planes of
child i of a wide node on axis a are

- ``lo[a] = X(origin[a]) x+ (qlo[a][i] x 2^e[a])``, rounded toward minus
  infinity,
- ``hi[a] = X(origin[a]) x+ (qhi[a][i] x 2^e[a])``, rounded toward plus
  infinity,

where ``e[a]`` is the exponent of the axis (-128 to 127) and q is the
unsigned byte of the plane (0 to 255).
These sums and the four directed sums of an oriented node (Oriented box
test) are the only XF operations that do not round to nearest even.

The term ``q x 2^e`` is exact in XF for every q and e. The exact sum is a
multiple of 2^-149 and below 2^136 in magnitude, so no sum can overflow or
underflow, and the rounding only cuts the significand to 24 bits. The sum is
formed exactly and rounded once. A lo plane is the largest XF number that is
not above the exact sum, and a hi plane is the smallest XF number that is
not below it. For a negative sum the lo plane therefore has the larger
magnitude. A rounding that carries out of the significand raises the
exponent by one. For example, origin -1 with e = -30 and q = 1 gives the
exact sum -1 + 2^-30, which becomes a lo plane of -1 and a hi plane of
-1 + 2^-24.

A q of zero gives ``X(origin[a])`` exactly in both directions, a zero origin
of either sign included. A nonzero q gives a zero sum only when the origin
is exactly ``-q x 2^e``, and that plane is +0 in both directions, as for
every exact cancellation in XF. The sign of a zero plane has no effect on
which children are entered or on their order.

Box test
~~~~~~~~

The box pipeline takes one node a cycle in eight lanes, child i in lane i.
An FP32 node uses lanes 0 to 3, and lanes 4 to 7 enter nothing. A child is
not entered, and its reference is never read, when

- it is child i of a wide node with bit i of the valid mask clear,
- it is a child of a wide node whose origin holds a NaN or an infinity
  (such a node enters no child), or
- one of its six planes is a NaN, which only an FP32 node can hold.

Every other child of an FP32 node or of a wide node that is not oriented
is tested on its planes, for each axis a, with origin ``o`` and ``r`` from
the per-ray constants:

1. ``near`` is lo[a] when the sign bit of ``r[a]`` is clear, else hi[a].
   ``far`` is the other plane.
2. ``dn = near x- X(o[a])`` and ``df = far x- X(o[a])``.
3. ``tn = dn xx r[a]`` and ``tf = df xx r[a]``. A product of a zero and an
   infinity is taken as -infinity for ``tn`` and +infinity for ``tf``, so an
   origin on the plane of an axis with a zero direction counts as inside.
4. ``t_enter = max(max(tn[0], tn[1]), tn[2])`` and
   ``t_exit = min(min(tf[0], tf[1]), tf[2])``.
5. Widening: ``t_enter`` is multiplied in XF by 1 - 2^-20 when it is greater
   than zero and by 1 + 2^-20 otherwise. ``t_exit`` is multiplied by
   1 + 2^-20 when it is greater than zero and by 1 - 2^-20 otherwise.
6. The child is entered when
   ``max(t_enter_w, X(tmin)) <= min(t_exit_w, X(t_best))``, where ``t_best``
   is the ray's committed hit distance, or tmax while it has no hit.

A child is tested as written. A child whose lo plane lies above its hi plane
on an axis needs no special case, and the outward rounding of a wide node
can make such a child enterable. For example, origin 2^30 with e = -10,
qlo = 5 and qhi = 4 gives the planes 2^30 and 2^30 + 128. This only adds
visits. Nothing in the content of a node line is an error: a wide node may
hold any exponent, valid mask and q values, and no node ends a ray or logs
an event by what its bounds hold. The references of entered children are
checked when they are taken.

Entered children are ordered by ``t_enter_w``, nearest first, ties by the
lower child index. An FP32 node enters up to four children and a wide node
up to eight. The children of an oriented node are tested as in Oriented box
test, and the entry rule and the order are the same.

No XF result on this path can overflow or underflow for finite FP32 inputs
and the planes of a wide node with a finite origin, so the widening by
2^-20 covers the three roundings of steps 2 to 4 at every magnitude, and a
box test never rejects a box that a float64 slab test enters. For a wide
node that box is the child's exact box, whether the float64 test takes its
planes exactly or rounded to float64. Each dequantized plane is a float64
number on or outside the exact plane. Rounding is monotonic, so it also lies
on or outside that plane rounded to float64, and in exact arithmetic every
ray that enters the smaller box enters the larger one. The roundings after
dequantization are the three of an FP32 node, which the widening covers
with the same margin.

Oriented box test
~~~~~~~~~~~~~~~~~

An oriented node rotates the ray once, and its eight children share the
rotated ray. With ``o`` and ``d`` the FP32 origin and direction of the ray
record that the box pipeline gets (the world ray in TLAS mode and the object
ray in BLAS mode) and ``R[a][j]`` the exact XF value of the rotation entry
in row a and column j:

1. ``o'[a] = ((R[a][0] xx X(o[0])) x+ (R[a][1] xx X(o[1]))) x+ (R[a][2] xx X(o[2]))``
   and ``d'[a]`` the same with ``d``, every product and sum rounded to
   nearest even. A product with a zero factor is a zero whose sign is the
   exclusive or of the two signs, and an entry of 0 counts as +0.
2. ``Eo = 2^(e - 18)``, where e is the exponent of the largest ``|o[j]|``
   (2^e <= max ``|o[j]|`` < 2^(e+1)), taken from the FP32 bits, so a subnormal
   component counts by its leading one bit. ``Eo`` is +0 when every
   component of ``o`` is zero. ``Ed`` is formed from ``d`` the same way.
3. ``oL[a] = o'[a] x+ Eo`` rounded toward plus infinity,
   ``oU[a] = o'[a] x+ (-Eo)`` rounded toward minus infinity,
   ``sL[a] = d'[a] x+ Ed`` rounded toward plus infinity and
   ``sU[a] = d'[a] x+ (-Ed)`` rounded toward minus infinity. Each is the
   exact sum rounded once to 24 bits. An exact zero sum of two operands of
   opposite signs is +0 when rounded toward plus infinity and -0 when rounded
   toward minus infinity, and a sum of two zeros of one sign keeps that sign,
   as in IEEE 754.
4. ``rL[a] = rcpx(sL[a])`` and ``rU[a] = rcpx(sU[a])``, where ``rcpx`` of an
   XF value is its reciprocal correctly rounded to nearest even in XF, with
   1/±0 = ±infinity and 1/±infinity = ±0. Its result cannot overflow or
   underflow for these inputs.
5. For child i and axis a, ``tL = (lo[a] x- oL[a]) xx rL[a]`` and
   ``tU = (hi[a] x- oU[a]) xx rU[a]``. The lower plane is an entry when the
   sign bit of ``rL[a]`` is clear and an exit when it is set. The upper plane
   is an exit when the sign bit of ``rU[a]`` is clear and an entry when it is
   set. A product of a zero and an infinity is -infinity for an entry and
   +infinity for an exit.
6. ``t_enter`` is the maximum of the entries of the three axes, or
   -infinity if there is none, and ``t_exit`` is the minimum of the exits,
   or +infinity if there is none. Widening, the entry rule and the order are
   steps 5 and 6 of Box test.

The valid mask, the origin check and the planes of the children are those
of Box test and Dequantization. An axis-aligned node is the special case
``oL = oU = X(o)`` and ``rL = rU = r``: the lower plane is then the near
plane when the sign bit of ``r[a]`` is clear and the far plane when it is
set, every axis has one entry and one exit, and the result is that of Box
test bit for bit.

For example, the 45 degree rotation about z (r00 = r01 = r11 = 11585,
r10 = -11585, r22 = 16384, the others 0) and d = (1, 1, 0) give the exact
rotated component (R d)[1] = 0. ``d'[1]`` is 0 too, ``Ed`` = 2^-18, and the
axis gets ``sL`` = 2^-18 and ``sU`` = -2^-18, so both of its planes are
entries and it has no exit. A ray whose rotated origin lies inside a thin
slab on that axis stays inside it for every t, and the test never lets it
leave.

The test is conservative. For t >= 0, which intake guarantees through
tmin >= 0, let p(t) be the exact rotated point R o + t R d of the FP32 ray
and the stored R. Because every entry has magnitude at most 2, the three
products of step 1 and its two sums have magnitudes of at most 2, 2, 2, 4
and 6 times max ``|o[j]|``, up to the tiny errors carried along. Each rounding
adds at most 2^-24 of its result, so the five roundings together add less
than 17 x 2^-24 x max ``|o[j]|`` < 17 x 2^(e-23), which is below 2^(e-18). So
``|o'[a] - (R o)[a]| < Eo`` and ``|d'[a] - (R d)[a]| < Ed``, and
p(t)[a] >= oU[a] + sU[a] t and p(t)[a] <= oL[a] + sL[a] t for every t >= 0.
A t at which p(t) lies inside slab a therefore satisfies
sL[a] t >= lo[a] - oL[a] and sU[a] t <= hi[a] - oU[a], which is the interval
that step 5 computes before its last three roundings. The directed roundings
of step 3 only widen that interval, and the subtract, reciprocal and
multiply that follow are the three roundings that the widening by 2^-20
covers, with the same margin as for an axis-aligned node, because no XF
value on this path can overflow or underflow: ``|sL|`` and ``|sU|`` are at
least about 2^-191 when they are not zero, and every product stays within
about 2^±330. The box test of an oriented node therefore never rejects a
child that the float64 slab test of the ray rotated by the stored R enters,
with R o and R d computed in float64 from the FP32 ray and the planes taken
exactly or rounded to float64. A single reciprocal of ``d'`` with a
relative margin would not be enough: a rotated component that is exactly
zero comes out of step 1 as a small number, and the computed ray would
leave a thin slab at a finite t while the exact ray stays in it.

Triangle test
~~~~~~~~~~~~~

For one triangle with vertices v0, v1, v2:

1. ``A[j] = v0[j] - o[j]``, ``B[j] = v1[j] - o[j]``, ``C[j] = v2[j] - o[j]``.
2. ``Ax = A[kx] - (Sx x A[kz])`` and ``Ay = A[ky] - (Sy x A[kz])``, and
   likewise ``Bx``, ``By``, ``Cx``, ``Cy``.
3. ``U = (Cx x By) - (Cy x Bx)``, ``V = (Ax x Cy) - (Ay x Cx)``,
   ``W = (Bx x Ay) - (By x Ax)``.
4. An edge function that is ±0 is recomputed as
   ``(float)((double)a * b - (double)c * d)`` from the same operands, with the
   double products exact and the difference rounded to double and then to
   float, exactly as C computes it.
5. A NaN in U, V or W is a miss. Mixed signs are a miss: some of U, V, W are
   below zero and some are above zero. Zeros belong to neither side.
6. ``det = (U + V) + W``. A det of ±0 is a miss.
7. The triangle is front-facing when ``det > 0``, inverted when the instance
   flips facing. Unless the instance disables culling, CULL_BACK_FACING misses
   back-facing and CULL_FRONT_FACING misses front-facing triangles. Opacity is
   resolved as in Ray request, and CULL_OPAQUE and CULL_NON_OPAQUE miss
   triangles of that final opacity.
8. ``Az = Sz xx X(A[kz])``, and likewise ``Bz`` and ``Cz``.
   ``T = ((X(U) xx Az) x+ (X(V) xx Bz)) x+ (X(W) xx Cz)``.
9. ``q = rcpx(det)``, ``t = F(T xx q)``, ``u = F(X(U) xx q)`` and
   ``v = F(X(V) xx q)``.
10. The triangle is hit when ``tmin <= t`` and either ``t < t_best``, or the
    ray has no committed hit and ``t <= t_best``. A NaN t is a miss.

The two triangles of a line are resolved in order, triangle 0 first, each
against the hit state left by the one before. An opaque hit is committed and
becomes the ray's closest hit. If the ray terminates on first hit, it ends
there. A non-opaque hit stops the line and goes out as a candidate. After the
candidate is resumed, the line is tested again without the triangles up to
and including the candidate, against the hit state after the resume. The
line may have been evicted from the cache by then, which changes nothing seen
at the ports except timing.

Instance transform
~~~~~~~~~~~~~~~~~~

At intake every accepted ray gets ``w0 = 1 - ray_time``, one FP32 subtraction,
which is kept with the world ray. For a motion record the matrix M used
below is interpolated per element from M0 and M1 of the record as

``m[i][j] = (w0 x m0[i][j]) + (ray_time x m1[i][j])``

with both products and the sum rounded as FP32 operations in that order.
For a static record M is M0 unchanged. Because 0 x infinity is NaN, a
motion record with a NaN or infinite element in either matrix has a bad M
at every time, 0 and 1 included. At time 0 M equals M0 and at time 1 it
equals M1, except that an element may be a zero of the other sign, which
changes no step below. For example, M0 = diag(1, 1, 1) and
M1 = diag(-1, 1, 1) give a singular M at time 0.5 exactly, and at no other
time.

1. The instance is skipped as a miss when ``instance mask AND ray mask`` is
   zero.
2. The matrix is bad when an element is NaN or infinite, or when the
   determinant test below fails. With
   ``c0 = (m11 x m22) - (m12 x m21)``, ``c1 = (m10 x m22) - (m12 x m20)``,
   ``c2 = (m10 x m21) - (m11 x m20)``,
   ``det = ((m00 x c0) - (m01 x c1)) + (m02 x c2)`` and
   ``P = ((|m00| x ((|m11| x |m22|) + (|m12| x |m21|))) + (|m01| x ((|m10| x |m22|) + (|m12| x |m20|)))) + (|m02| x ((|m10| x |m21|) + (|m11| x |m20|)))``,
   the test passes only when ``P`` is finite, ``P >= 2^-100`` and
   ``|det| > 2^-20 x P``. The rounding error of ``det`` is below
   2^-22 x P, so an exactly singular matrix never passes, and a matrix whose
   determinant is within that bound of zero is treated as singular.
3. ``o'[i] = (((m[i][0] x ox) + (m[i][1] x oy)) + (m[i][2] x oz)) + m[i][3]``
   and ``d'[i] = ((m[i][0] x dx) + (m[i][1] x dy)) + (m[i][2] x dz)``.
4. The instance is bad when ``o'`` or ``d'`` holds a NaN or an infinity, or
   every component of ``d'`` is zero.
5. The object ray's constants follow Per-ray constants from ``d'``. Its tmin,
   flags and mask are the world ray's. Distances are not rescaled, so a hit
   distance in object space is a distance along the world ray.

A bad instance is a miss for the ray and a BAD_MATRIX log event carrying the
instance index. A masked-out instance is a miss without an event, and its
matrix is not judged. Steps 2 to 5 run on M, so a motion instance can be
good for one ray and bad for another ray at another time.

Traversal
---------

Each ray's walk is a fixed sequence of steps, so the closest hit, the order of
candidates and the number of visits are the same on every run. Rays run
interleaved, but the only thing one ray's walk can see of another's is
timing.

A ray keeps a mode (TLAS or BLAS), a stack of child references, a visit
count, the committed hit and ``t_best`` (the committed hit's t, or tmax while
it has none). In BLAS mode it also keeps the instance it entered, the depth
of the stack at entry (the boundary) and a continuation, which is the TLAS
entry that was on top of the stack when the instance was entered.

Taking a reference
~~~~~~~~~~~~~~~~~~

The walk starts by taking ``tlas_root`` in TLAS mode. Taking a reference
means:

1. Skip filters. A triangle leaf under SKIP_TRIANGLES or a procedural leaf
   under SKIP_PROCEDURAL is not taken. As the TLAS root it ends the ray with
   MISS, as a BLAS root it makes the instance a miss (the walk pops), and as a
   child of a node it is dropped before the node's children are ordered onto
   the stack.
2. An instance reference in BLAS mode, including a BLAS root, ends the ray
   with NESTED_INSTANCE.
3. A procedural leaf goes out as a candidate. It is not a visit.
4. Otherwise every line read is one visit, and a node of either format is
   one line. The exception is a triangle line read again after a candidate
   (see Candidates and resume). Before each line, a ray whose visit count is
   VISIT_LIMIT or more ends with VISIT_LIMIT. Then the count is incremented
   and the line is checked against the window (WINDOW).

Node
~~~~

The box test orders the entered children nearest first, up to four of an
FP32 node and up to eight of a wide node. Children removed by the skip
filters are dropped. With no child left the walk pops. Otherwise the nearest
is taken next and the others, up to seven, are pushed farthest first, so the
second nearest ends up on top of the stack. The pushes of one node are one
step of the walk, made before the next reference is taken. Pushes that do
not fit under the stack limit are dropped, as described in Stack limit.

The format of a node decides only how its line is read and tested. Its
children are taken alike, whatever their formats and whatever the format of
the node's parent.

Triangle leaf
~~~~~~~~~~~~~

The leaf's lines are visited in order, each resolved as in Triangle test. A
commit updates the hit record (t, u, v, primitive ID, facing, and the
instance fields in BLAS mode). A ray that terminates on first hit ends with
HIT at its first commit. A candidate stops the walk until the shader answers
it. When the last line is done the walk pops.

Instance
~~~~~~~~

An instance leaf (TLAS mode) reads the record and runs Instance transform. A
masked-out or bad instance is a miss and the walk pops. Otherwise the ray
enters the BLAS: the top TLAS entry, if any, is popped into the continuation,
the boundary is set to the depth after that pop, and the BLAS root is taken in
BLAS mode.

Pop
~~~

In BLAS mode with the stack at the boundary the ray leaves the BLAS. It
returns to TLAS mode, and takes the continuation, or ends if there is none.
In TLAS mode with an empty stack the ray ends with HIT if it has a committed
hit and MISS otherwise. In every other case the top entry is popped and
taken.

Stack limit
~~~~~~~~~~~

A ray's stack holds 256 entries, the first 16 of them on chip. The pushes of
a node are made in their order, farthest child first, each counting one
entry, and those that would take the stack past 256 entries are dropped.
For example, a wide node that pushes seven children at a depth of 252 keeps
the four farthest and drops the other three. A ray that drops a push is
marked as overflowed, and the mark stays until the ray ends. A marked ray
walks exactly as an unmarked one: it takes the nearest child, sends its
candidates and counts its visits toward VISIT_LIMIT.

A marked ray that would end with HIT or MISS ends with STACK_OVERFLOW
instead, with no hit fields. This applies wherever HIT or MISS would be
given, that is at the end of the TLAS, at a commit under
TERMINATE_ON_FIRST_HIT and on an ``end`` command. Every other ending keeps
its own code, so a marked ray that reaches the visit limit ends with
VISIT_LIMIT. A child that points back at an ancestor therefore ends with
VISIT_LIMIT however many entries each trip around the loop pushes.

The stack's memory traffic is described in Stack spill and fill.

Candidates and resume
~~~~~~~~~~~~~~~~~~~~~

A candidate response carries a handle made of the slot and a 4-bit sequence
number. Each slot's number is zero after reset and is incremented (modulo 16)
for every candidate of the slot, before it is sent, so the first candidate
of a slot after reset carries 1. Slot reuse does not reset it. The ray waits
from the cycle the shader accepts the candidate. A resume command whose slot is not
waiting, or whose sequence number differs from the last candidate's, is
dropped and logged as BAD_RESUME. That includes a second command for the same
candidate and a command sent before the candidate response was accepted.

When a dropped command and an accepted final error response need the error
log in the same cycle, the response's event goes first, and the response
stream can pause for one cycle to let the command's event through. The
BAD_RESUME event of a dropped command reaches the error log at most four
cycles after the command is accepted, or at most three cycles after the
command before it was passed to traversal control or logged, whichever is
later. A dropped command therefore holds back the commands behind it by at
most two cycles, even while final error responses are accepted every cycle.

=========  ==================================================================
Command    Effect
=========  ==================================================================
accept     commits the candidate and continues the walk
ignore     continues the walk without a commit
end        commits the candidate and ends the ray with HIT, or with MISS if
           it still has no committed hit
=========  ==================================================================

A command accepted at the same edge as its candidate acts on it. A triangle
candidate is committed with its own fields. A procedural candidate is
committed with the command's t, zero u, v and facing, and ``prim_kind`` = 1,
but only when ``tmin <= t`` and either ``t < t_best`` or the ray has no
committed hit and ``t <= t_best``. Otherwise accept acts as ignore and end
ends the ray without a commit. A commit of a ray that terminates on first hit
ends it with HIT.

After a triangle candidate the walk continues with the rest of its line,
then the rest of the leaf. Reading the line again for the rest of it is not a
new visit for VISIT_LIMIT, but PERF_VISITS_TRI counts the delivery. A line
with no triangle left is not read again. After a procedural candidate it pops.

Final responses and slots
~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted ray gets exactly one final response. Final responses and
candidates of different rays leave in any order. A slot is free again once
its final response has been accepted and no AXI transaction of the slot is
outstanding. A ray takes a slot when the bin buffer releases it (see Ray
binning), and a ray retired at intake never takes one.

Stack spill and fill
~~~~~~~~~~~~~~~~~~~~

A ray's 16 on-chip entries form a ring of two halves of eight. When a push
would overflow the ring, the oldest half is written to its spill block (block
= depth of its first entry / 8) as one AXI write. A pop that finds the ring
empty with entries in memory reads the newest block back, and every read of
a ray waits until every earlier spill write of that ray has its write
response. In TLAS mode, a pop that empties a half while spilled entries
remain starts the read of the newest spilled block into the free half at
once, so the TLAS top is on chip before a BLAS needs it.

At BLAS entry the BLAS stack starts at the smallest multiple of eight that is
not below the TLAS depth, in the half that does not hold the TLAS top. The
entries skipped to reach it count toward the limit of 256. Older TLAS entries
in that half are written out by the first BLAS push, before it claims the
half. While in BLAS mode the ray uses only that half: when it is full it is
written out and reused, so BLAS pushes never spill the TLAS top and a BLAS
exit never waits for memory. A read that is still in flight when a push
claims its half is dropped on arrival, and the block stays valid in memory. A
read error on a block the ray still needs ends the ray with AXI_READ at its
next step, never at once, because the ray may have a node read in flight. A
read error on a dropped block is only logged. A spill write error ends the
ray with AXI_WRITE at its next step, or is only logged if the ray has ended.

Every AXI error response of the stack, and every spill block outside the
window, gives exactly one ending or one log entry. It is logged, and ends
nothing, when the ray has already ended, when the read was a dropped refill,
when the ray already has a recorded fault, or when the ray ends for another
reason before the fault is acted on. The log entry carries bits 31:0 of the
block address. When a stack error and a failing or outside line of the same
ray meet, either may end the ray, and its log entry carries that line or 0. A
ray that the stack ends with WINDOW or AXI_READ has info 0 in its log entry.
The window is checked per 32-byte block, and a block outside it is never
requested. A fill that still waits for write responses when its ray ends is
cancelled. A refill whose half is claimed before it is issued is still issued
and dropped on arrival.

A spill whose block lies outside the window is not issued, and its half is
lost. The spill records a WINDOW fault instead, which ends the ray with
WINDOW at its next step, before that step does anything else. The final
response has no hit fields, and the log entry carries the ray's slot and tag
with info 0. A candidate sent by the step that spilled still goes out, and
the command that answers it ends the ray with WINDOW without a commit. The
ray makes no push after the fault, and no spill, fill or refill of the ray is
issued after it. Spill writes issued before the fault complete as usual.
The fault ends nothing, and is only logged, in these cases:

- The step that spills also ends the ray, at the visit limit or with
  NESTED_INSTANCE. The ray keeps that ending. Its pushes may or may not be
  made, so the block is either never checked or its fault is logged.
- The ray's next line lies outside the window or gets a read error. The ray
  ends with WINDOW or AXI_READ for that line.
- The ray already has a recorded fault, which ends it.

Block b of a ray is first written when a TLAS push takes its stack past
8 x (b + 2) entries, at the first push of a BLAS whose stack starts at
8 x (b + 2), or when a BLAS push takes the stack past 8 x (b + 1) entries
while block b holds BLAS entries. Any later write of a block goes to an
address that was checked at its first write, so the ray's walk alone decides
whether and where it meets a spill block outside the window.

A fill or refill outside the window cannot arise. A block is read back only
after the ray has written it, and the window and spill base change only
while the unit is idle, so every block that a ray reads was checked when it
was written.

Ray binning
-----------

Accepted good rays wait in a bin buffer before they take a slot. The buffer
sorts them into 64 bins by a key of the origin's cell and releases them to
free slots one bin at a time, so rays that take slots together start in the
same region of the scene and share the lines they read first. Binning never
changes a ray's result, its response or its log events. It changes only the
order in which rays take slots, and so the order and timing of responses.

Acceptance and release
~~~~~~~~~~~~~~~~~~~~~~

The buffer holds 256 rays and the retire FIFO holds 8. Every accepted ray
claims a buffer entry and a place in the retire FIFO at acceptance, and
``ray_ready`` is high while both have an unclaimed entry and ENABLE is set. A
ray is screened in the cycle after its acceptance. A bad ray leaves its buffer
claim there, is retired with its status as in release 1.3, and never takes a
slot or enters a bin. A good ray leaves its retire claim and enters its bin. A
ray that has been released leaves its buffer claim, and an entry left in a
cycle can be claimed from the next cycle on.

A ray is released when a slot is free, and it takes that slot. The rays of
one bin are released in the order of their acceptance. A slot freed in a
cycle can be taken from the next cycle on. The unit never leaves a slot free
while the buffer holds a ray for more than one cycle, and that cycle comes
just before the first release of a turn (below). A ray that finds the buffer
empty, a slot free and no release in the cycle before is released at once,
without a turn, and takes its slot two cycles later after acceptance than in
release 1.3. A ray that follows a release by one cycle enters its bin
instead, and a turn can start on it from the second cycle after that.

STATUS.BIN_ENTRIES counts the claimed buffer entries: accepted rays that
have been neither released nor retired, including a ray in the cycle after
its acceptance. The unit is idle only when BIN_ENTRIES is zero as well (see
Registers). A reset abandons the rays in the buffer with every other ray in
flight, and none of them gets a response.

Bin key
~~~~~~~

BIN_CTRL.MODE selects the key, and BIN_CTRL.CELL_EXP (signed, -128 to 127)
sets the cell size 2^CELL_EXP. For each axis a the cell index is

   c_a = floor(o_a x 2^-CELL_EXP)

taken exactly, as a two's complement integer of unbounded width. Only the
two low bits of c_a are used, and they are exact for every finite origin,
however large. An origin component of +0 or -0 gives c_a = 0, a component in
[0, 2^CELL_EXP) gives 0, one in [-2^CELL_EXP, 0) gives -1 (low bits 11), and
a subnormal component is taken at its exact value like any other.

========  =======================  ==========================================
MODE      Name                     Key (bit 5 first)
========  =======================  ==========================================
0         OFF                      0
1         CELL                     c_z[1:0], c_y[1:0], c_x[1:0]
2         CELL_OCTANT              s_z, s_y, s_x, c_z[0], c_y[0], c_x[0]
3         reserved                 0, as OFF
========  =======================  ==========================================

s_a is the sign bit of direction component a, so -0 counts as negative.
CELL repeats every four cells on each axis and CELL_OCTANT every two. With
MODE = OFF every ray is in bin 0, and rays take slots in the order of their
acceptance.

Release order
~~~~~~~~~~~~~

Rays are released in turns. A turn releases from one bin, one ray a cycle
while a slot is free, and ends after the release that empties the bin or
after the release that brings the number of rays released since reset to a
multiple of 32. A ray released without a turn counts in that number. The
scheduler's age class moves on after every 32 rays that take a slot, so a
turn fills at most one age class. A ray that enters the turn's bin in the
cycle of its last ray's release keeps the turn going.

The first release of the next turn comes two cycles after the last release
of the turn before, or as soon as a ray and a slot are there while no turn
runs. The turn is chosen from the bins as they stand in the cycle before its
first release:

1. A bin that holds a ray and has been passed over by at least BIN_SKIP
   turns goes first. Among such bins the first after the bin of the last
   turn, in increasing index with wrap-around, is chosen, and the bin of the
   last turn comes last. After reset the bin of the last turn is 63.
2. Otherwise the bin that holds the most rays is chosen, the lower index on
   a tie.

Every bin keeps a count of the turns it has been passed over, from 0 to 15.
When a turn starts, its own bin's count is cleared, and the count of every
other bin that holds a ray goes up by one, up to 15. A turn never starts on
an empty bin. With BIN_SKIP = 0 every bin that holds a ray qualifies under
rule 1, and the bins take turns round robin.

Wait bound. Between two turns of a bin that holds rays, at most BIN_SKIP +
63 turns of other bins start. Every turn releases at least one ray, so a ray
that is p-th in its bin is released within p turns of its bin, and within
p x (BIN_SKIP + 64) turns in all. A turn of its bin that starts on a multiple
of 32 releases 32 rays or empties the bin. No bound in cycles exists,
because slots can be held for any time by rays that wait for a resume.

Register writes. BIN_CTRL and BIN_SKIP can be written at any time. A ray
accepted two or more cycles after the access phase of a BIN_CTRL write is
keyed with the new value, a ray accepted earlier with the old one, and a ray
accepted in the access cycle or the one after it with either. Rays already
in a bin stay there. A BIN_SKIP write applies to turns that start two or
more cycles after its access phase, and a turn in progress runs to its end
under the rule that started it.

Where requests meet
-------------------

===========================================  ===============================================
Case                                         Outcome
===========================================  ===============================================
several rays miss on one line                one AXI read; every waiter gets the same line
a lookup meets the install of its line       hit on the installed line, no second read
a lookup hits the way being replaced         treated as a miss, so the old line is never used
a miss finds every miss register busy        the ray waits and retries in arrival order
an error beat on a line with many waiters    every waiter ends with AXI_READ, other rays go on
several rays miss on one record              one 64-byte read; every waiter gets the same record
a record looked up after its read delivered  a new 64-byte read, because records are not cached
a line read as a record half and as a line   two reads; each ray gets its own half or line
several rays miss on one motion record       one 128-byte read; every waiter gets the same record
a motion record and a record half of a line  two reads; each ray gets the bytes its reference names
a motion record and a node line of a line    two reads; each ray gets the line as its own kind
a motion record looked up while its line is  a hit, served from the cache, no read
cached as a node or triangle line
a motion record looked up after its read     a new 128-byte read, because records are not cached
delivered
two rays ready at once                       express rays in push order, then the oldest age class, bounded as below
final responses and candidates of two rays   order is free
resume against the slot's next candidate     only the matching sequence number acts
resume for a slot that was freed and reused  dropped with BAD_RESUME unless handle matches
spill write and later fill of one ray        the fill is issued after the write response
spill block outside the window               not written, and the ray ends with WINDOW at its next step
register write while the unit is busy        window, spill base and invalidate get PSLVERR
a release and an acceptance in one cycle      independent; the released entry is free for acceptances from the next cycle
a free and a release in one cycle            the release takes another free slot; the freed slot can be taken from the next cycle
a BIN_CTRL or BIN_SKIP write during a turn   the turn runs on; the new values apply as stated in Release order
a window write right after an acceptance     the ray holds a buffer entry, so the write gets PSLVERR
reset with rays in the bin buffer            the rays are abandoned with no response, like rays in slots
===========================================  ===============================================

A ray waiting on a miss register is never starved: the replay of its line
takes the first free pipeline slot, or a pick of the scheduler after four
cycles.

Express rays (a BLAS entry after its transform, or a BLAS exit) are picked
in the order in which traversal control made them ready.

Without contention an express ray reaches S1 the cycle after traversal
control decides, so an instance record of either kind leads to the first
BLAS lookup within 40 cycles of its last R beat, even when a starvation pick
takes the express ray's cycle, and a BLAS exit leads to the next TLAS
lookup within 4 cycles.
Under contention an express ray that finds N - 1 express rays waiting ahead
of it is picked within N + ceil(N / 15) + 3 picks, which is 277 picks with
256 slots. While the fetch unit takes a pick every cycle it is picked within
N + 2 x ceil(N / 15) + 2 cycles, which is 294 cycles with 256 slots.

Every other ready ray is picked by age. A ray takes the current age class
when it takes a slot, and the class given to new rays moves on after every
32 rays that take a slot, round eight classes. A ray that intake retires at
once takes no slot and is not counted. A ray that takes a slot is counted
when traversal control first acts on it, with its first push or, when it
ends or answers with a candidate at once, with that response. When the class
given to new rays moves on to a class that still holds rays (the oldest),
those rays join the second-oldest class in the same cycle, which then
becomes the oldest. Intake never waits, and rays that outlive a whole round
gather in the oldest class. The oldest class that holds a ready ray is
picked first. Within a class the slots are picked in rotation, upward from
the slot picked last and wrapping at the last slot. A class chooses its next
slot when its previous choice is picked, or when it has no choice yet, so a
ray that becomes ready after that choice and behind the chosen slot waits
for the following round.

Such a ray is picked within 16 x 256 picks, plus at most 24 picks that were
already in the scheduler's pipeline, whatever the other rays do. While its
class is the oldest class with a ready ray, it is also picked before any
other ray of its class is picked twice. It then waits for at most one pick
of each other ready ray of its class, plus the starvation turns (every 16th
pick), the express picks that come first and the picks already in the
scheduler's pipeline. A ray that joins the older class in a merge starts
that count again, because it takes its place in the older class's rotation.

Registers
---------

The APB4 slave has zero wait states. A read returns the register values
and counts of its setup cycle. Addresses are byte addresses. Every
register is 32 bits. Writes honour ``PSTRB`` byte lanes. An unmapped address
reads zero and gets ``PSLVERR``.

===========  ==================  ============  ==========  ===================================================
Address      Name                Access        Reset       Fields
===========  ==================  ============  ==========  ===================================================
0x000        CTRL                rw            0x1         0 ENABLE, 1 INVALIDATE (write 1, reads 0, idle only)
0x004        STATUS              ro            \-          0 IDLE, 13:4 BIN_ENTRIES, 24:16 SLOTS_IN_USE
0x008        VERSION             ro            0x00010004  31:16 major release, 15:0 minor release
0x010        WINDOW_BASE_LO      rw, idle      0           31:7 address bits 31:7, 6:0 read 0
0x014        WINDOW_BASE_HI      rw, idle      0           15:0 address bits 47:32
0x018        WINDOW_LIMIT_LO     rw, idle      0           31:7 address bits 31:7 (exclusive limit)
0x01C        WINDOW_LIMIT_HI     rw, idle      0           15:0 address bits 47:32
0x020        SPILL_BASE_LO       rw, idle      0           31:10 address bits 31:10, 9:0 read 0
0x024        SPILL_BASE_HI       rw, idle      0           15:0 address bits 47:32
0x028        VISIT_LIMIT         rw            4096        23:0
0x030        IRQ_ENABLE          rw            0           0 LOG
0x034        IRQ_STATUS          ro            0           0 LOG (error log not empty)
0x040+4c     ERR_COUNT[c]        ro, wc        0           saturating count of events with code c (2 to 15)
0x080        LOG_STATUS          ro, wc        0           5:0 entries, 31:16 dropped entries (saturating)
0x084        LOG_HEAD0           ro            0           31 valid, 30:29 read 0, 28:24 code, 23:16 slot, 15:0 tag
0x088        LOG_HEAD1           ro, pop       0           info of the head entry, a read pops it
0x090        ERR_COUNT_TIME      ro, wc        0           saturating count of events with code 16 (BAD_TIME)
0x0A0        BIN_CTRL            rw            0x00000401  1:0 MODE, 15:8 CELL_EXP (signed)
0x0A4        BIN_SKIP            rw            0xF         3:0 BIN_SKIP
0x0C0        PERF_CYCLES         ro, wc        0           cycles since the last clear
0x0C4        PERF_RAYS_ACCEPTED  ro, wc        0           ray requests accepted, bad ones included
0x0C8        PERF_RAYS_RETIRED   ro, wc        0           final responses accepted by the shader
0x0CC        PERF_VISITS_BOX     ro, wc        0           node lines delivered to the box pipeline
0x0D0        PERF_VISITS_TRI     ro, wc        0           triangle lines delivered
0x0D4        PERF_VISITS_XFORM   ro, wc        0           instance records delivered
0x0D8        PERF_CACHE_HITS     ro, wc        0           lookups that hit
0x0DC        PERF_CACHE_MISSES   ro, wc        0           lookups that missed
0x0E0        PERF_BIN_RAYS       ro, wc        0           rays that entered a bin (not those released at once)
0x0E4        PERF_BIN_TURNS      ro, wc        0           turns of the bin buffer started
===========  ==================  ============  ==========  ===================================================

``wc`` means that a write of any value clears the register (for LOG_STATUS,
the dropped count), whatever ``PSTRB``. A clear in the same cycle as new
events leaves the count of those events. ERR_COUNT for codes 0 and 1 reads
zero. The performance counters wrap, and they count a wide node as one node
line, like an FP32 node. A lookup retried after finding every miss register
busy counts again in PERF_CACHE_HITS or PERF_CACHE_MISSES. A write of
VISIT_LIMIT applies to the later visit checks of every ray, those in flight
included. Writes to read-only registers are ignored without an error. An
address that is not a multiple of four is unmapped. ``PPROT`` is ignored.

The unit is idle when no slot is in use, no bin buffer entry is claimed
and no AXI transaction is outstanding. Window base and limit, spill base and INVALIDATE can be written
only while the unit is idle. A write to them at any other time gets
``PSLVERR`` and changes nothing, so every check in flight uses the register
values it started with. A ray accepted at the edge that ends the write's
setup cycle makes the unit busy for that write, and one accepted at the edge
that ends its access cycle does not. The window holds (``WINDOW_LIMIT`` -
``WINDOW_BASE``) / 128 lines, or none when the limit is not above the base,
and at most 2^30 lines. Writing the window base does not invalidate the
cache by itself, because the cache holds window-relative lines. Software must set INVALIDATE after it
changes the memory contents or the window base.

ENABLE low stops the intake of new rays. Rays already accepted run to their
final response.

Error log
~~~~~~~~~

Every event is counted in ERR_COUNT of its code and written to the error log,
a FIFO of 32 entries. An event that finds the log full is counted as dropped.
Events are:

================  ============================================  =================
Code              When                                          Info
================  ============================================  =================
2 to 7, 16        a ray is retired at intake (slot 0)           0
8 to 13           a ray's final response is accepted            line number for
                                                                WINDOW and AXI_READ
                                                                of a line, else 0
14 BAD_MATRIX     an instance fails the matrix check            instance index
15 BAD_RESUME     a resume command is dropped                   bits 13:2 handle,
                                                                1:0 command
12 AXI_WRITE      a spill write fails after its ray ended       spill block address
                                                                bits 31:0
9 WINDOW          a spill block outside the window ends no ray  spill block address
                                                                bits 31:0
================  ============================================  =================

A BAD_MATRIX entry carries the ray's slot and tag. A BAD_RESUME entry carries
tag 0 and the slot of its handle. A log pop makes room for events from the
next cycle on.

``irq`` is registered, so it is high in a cycle when, in the cycle before,
IRQ_ENABLE.LOG was set and the log was not empty.
