========================
Texture sampler design
========================

The sampler is a pipeline that never reorders. A request enters the probe
generator, which turns it into one quad per clock: one bilinear quad per probe
and level. The address unit finds each quad's four texels, the lines that hold
them and the texels' places in those lines. The tags look the lines up, take a
reference on each and send misses to the fill unit, and the quad waits in the
quad FIFO of the data unit until its lines have arrived. The head quad then
reads its four texels in one clock and passes them to the filter, which blends
the quads of a sample into one response.

.. code-block:: text

    request ─► probe ─► address ─► tags ──────► quad FIFO ─► data banks ─► filter ─► response
                 ▲                   │ misses      ▲  present     ▲            │
                 │ slots             ▼             │              │ beats      │ credits
    APB ─────► registers ─ inv ─► fill unit (AXI4 read master) ───┘            │
                                                 ▲                             │
                 data unit ◄────────────────────────────────────────────────────┘

Units
=====

.. csv-table::
   :header: "Module", "Job"
   :widths: 24, 76

   "``krl_smp_probe``", "Screens the request, captures its slot, computes the probe count, the probe level and the half step along the major axis, and issues the quads"
   "``krl_smp_exp_table``", "The constant table of 2^(j/256), generated"
   "``krl_smp_addr``", "Level size and start line, probe position, wrapping, the quad's texels, lines, banks and weights"
   "``krl_smp_tags``", "Four tag banks, lookups, allocation, reference counts, invalidate"
   "``krl_smp_fill``", "AXI4 read master and the writes into the data banks"
   "``krl_smp_data``", "Quad FIFO, present bits, the four data banks, reference release"
   "``krl_smp_filter``", "Format decode, the exact sum of a sample's quads, the status merge, the rounding to FP32 and the output queue"
   "``krl_smp_blend``", "Bilinear blend and level weight of one channel, one instance per channel"
   "``krl_smp_srgb_table``", "The constant sRGB table, generated"
   "``krl_smp_regs``", "APB4 registers, slots, counters and status"

Lines and banks
===============

Every dimension of a level is a power of two and a tile holds an even number
of texels each way, so the four texels of a quad lie in tiles of four
different parities (tile x mod 2, tile y mod 2), or some of them share a tile.
The tags therefore have four banks chosen by tile parity, and a quad looks up
at most one line in each, all in one clock. In the same way the four texels
have four different texel parities unless two of them are one texel, so the
data has four banks chosen by texel parity and a quad reads them all at once.
A quad never conflicts with itself in either.

A line slot is {tag bank, set, way}. In the default build every tag bank is
a single set of 32 ways, so a line can take any way of its bank (see
Associativity below). A build with several sets per bank picks the set by
the XOR of four fields of the line address (byte address / 64), each as wide
as the set index and starting at bit 1, because bit 0 barely changes within a
bank. A line is keyed by its address and its texel size, since the data banks
split a line by texel parity and where that puts a byte depends on the texel
size.

Each data bank row holds one line's texels of one parity class, 16 bytes in
every format. Texel (tx, ty) of its tile goes to entry
j = (ty >> 1) · (tile width / 2) + (tx >> 1). Beat 0 of a read carries the
first half of the tile's rows, which is the low 64 bits of every bank's row,
so the fill unit writes all four banks with every beat.

References
==========

Each way has a valid bit, a stale bit and a reference count. A quad enters
the tags only as a whole: every miss must find a way with no references,
every fill queue it needs must have room and the quad FIFO must have room.
It then takes one reference on each of its lines, hit or new. The data unit
drops them when the quad has read its texels. Because a referenced line is
never a victim, every quad in the FIFO finds its lines when it reaches the
head. A victim is the lowest way that is free or stale with no references,
else the next way with no references after the set's round-robin pointer.

Invalidate sets the stale bit of every way. Stale ways never hit, so a later
lookup allocates a fresh copy while quads in the FIFO still read the stale
one. A fill that ends with an error also marks its line stale, so the quads
that hold it see the error and a later lookup reads the line again.

The present and error bits of each line are kept in the data unit. An
allocation clears them and the last beat of the line's read sets them. A line
is reallocated only when its count is zero, so no queued quad still waits for
its old contents.

Associativity
=============

A line stays referenced from its lookup until the last quad that uses it has
read it. While a miss is outstanding the quad FIFO fills behind it, so the
referenced lines are those of the last 200 or so quads. On a textured scan
they form a band of tiles around the current row, on one or two levels. The
band is far smaller than the cache, and a miss waits only when every way it
may use is referenced, so what matters is how the band falls onto the ways.

With eight sets of four ways per bank, the XOR fold put more than four lines
of such a band into one set. For example, in a 256 x 256 RGBA8 level a tile
row is 64 lines, so two tiles of one bank that are two rows apart along the
scan differ by 128 plus a few lines, and the fold maps several of them to one
set, together with a tile of the next level. Each such miss held the tags
until the FIFO head had read one of those lines, and the head was itself
waiting on reads, often for over a hundred cycles. The sparse trilinear scan
of the ``throughput`` test then ran at 0.769 quads per clock with 94.6% of
lookups hitting (``make test``). No fold of the line address can spread a
tile grid in both directions, because the row pitch in lines differs between
levels and textures, and a scan at another angle finds other collisions.

We therefore make each bank one set of 32 ways. A miss then waits only when
all 32 lines of its bank are referenced, and the same scan runs at 1.000
quads per clock (``make test``, ``throughput``). The compare stage matches a
line against all 32 keys of its bank instead of the four keys of one set,
which removes the set multiplexers and adds comparators. The tags come to
41,636 cells and 6,438 um2, against 43,721 cells and 6,196 um2 with eight sets
of four ways, and their worst setup slack at the slow corner is 1,219 ps
(``make synth SYNTH_TOP=krl_smp_top``).

Pipeline
========

Every unit passes quads on with valid and ready, and each stage register
holds its quad while the next stage is full. The table gives each unit's
latency with nothing stalled. An isotropic sample whose lines are cached
takes 27 to 29 cycles from request to response in the ``latency`` test.

.. csv-table::
   :header: "Unit", "Cycles", "From, to"
   :widths: 20, 10, 70

   "Probe generator", "4", "Request taken, first quad valid"
   "Address unit", "6", "Quad taken, quad valid at the tags"
   "Tags", "2", "Quad taken, quad pushed into the quad FIFO"
   "Data unit", "3", "Quad pushed into an empty FIFO, texels valid at the filter"
   "Filter", "11", "Last quad of a sample in, response valid"

The probe generator holds up to four requests behind the sample it is
expanding: a two-entry input buffer and two compute stages. Each quad takes
its offset c_k from its own probe index, so no quad waits for the one before.
The address unit forms each axis in four stages (step, offset, position,
wrap) beside the level start, which is a closed form of the sum of the
earlier levels' tiles, computed from two bit masks and a small count.

The tags compare a quad's keys in one stage and act in the next. Only the
acting stage writes keys, so the compare folds in the previous quad's
allocations by comparing against that quad, and reads valid, stale and
count bits as they are in the acting cycle. Invalidates, fill errors and
releases therefore need no correction.

Filter arithmetic
=================

The bilinear sum of one channel is formed as
2^16·c0 + 2^8·fx·(c1 − c0) + 2^8·fy·(c2 − c0) + fx·fy·(c3 − c2 − c1 + c0),
which equals the four-weight sum with three 8-bit multiplies. It is scaled
by the quad's level weight and added into a 45-bit accumulator, the one
loop-carried path. The blend and the level weight of each channel sit in
their own ``krl_smp_blend`` (code width 17 for R, G and B, 8 for alpha),
which holds the three blend stages and the product stage. The filter keeps
the valid bits, the fractions and the quad's other fields of those stages
and drives the blends' stage enables, so the layout can place each channel
as a leaf of its own. The rounding stage splits A into q = ⌊A / 255⌋ and
r = A mod 255. The binary expansion of A / 255 is q followed by r repeating
every 8 bits, so five copies of r below q give the round bit and an exact
sticky bit, and an exact tie can only happen when r is zero. Channels with
a scale of 65536 are only normalized.
