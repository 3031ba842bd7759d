============================
Texture sampler interface
============================

The texture sampler filters a 2D mip-mapped texture at the footprint that
Krump-LOD returns with every hit. A request names a texture slot, the
coordinates (u, v) and the footprint: the mip level of the major axis
(``lod``), the mip level of the minor axis (``lod_minor``) and the direction of
the major axis in texture space (``axis_u``, ``axis_v``). We take up to 16
trilinear probes along the major axis, average them, and return four FP32
channels. Texels are read over our own AXI4 read master into a 128-line
cache, and the texture slots are set over our own APB4 register port. The
sampler works without Krump-LOD, and a requester with an isotropic footprint
sets ``lod_minor`` equal to ``lod``.

This page is the contract seen at the ports and registers. Every value that
the testbench checks is defined here exactly, so every sample can be compared
bit for bit with a model.

Clock and reset
===============

There is one clock, ``clk_i`` (400 MHz), and one active-low reset, ``rst_ni``,
asserted asynchronously and released synchronously to ``clk_i``. Reset drops
every sample in flight, every cached line and every outstanding read, and the
registers return to their reset values, so every slot is disabled. The
requester, the response side and the AXI interconnect must be reset with the
sampler, because reads outstanding at reset are never completed on our side.

While ``rst_ni`` is low, ``req_ready_o``, ``rsp_valid_o``, ``arvalid_o``,
``rready_o``, ``pready_o`` and ``pslverr_o`` are low. The readies are flops
that are cleared by reset and set by the first rising edge of ``clk_i`` at
which ``rst_ni`` is high. Counting the first cycle after reset as cycle 0,
``req_ready_o``, ``rready_o`` and ``pready_o`` are low in cycle 0 and high
from cycle 1 (``req_ready_o`` unless the sampler is busy, see below). A
request presented in cycle 0 is held off and accepted later, never lost. An
APB access whose setup phase is in cycle 0 completes normally, and one
already in its access phase in cycle 0 sees one wait state. No state needs an
initialization sequence.

Ports
=====

.. csv-table::
   :header: "Port", "Direction", "Width", "Description"
   :widths: 22, 8, 12, 58

   "``clk_i``", "in", "1", "Clock"
   "``rst_ni``", "in", "1", "Asynchronous reset, active low"
   "``req_valid_i``", "in", "1", "Sample request valid"
   "``req_ready_o``", "out", "1", "Sample request ready"
   "``req_i``", "in", "``req_t``", "Sample request"
   "``rsp_valid_o``", "out", "1", "Sample response valid"
   "``rsp_ready_i``", "in", "1", "Response side ready"
   "``rsp_o``", "out", "``rsp_t``", "Sample response"
   "``arvalid_o`` to ``arqos_o``", "", "", "AXI4 read address channel, as below"
   "``rvalid_i`` to ``rlast_i``", "", "", "AXI4 read data channel, as below"
   "``psel_i`` to ``pslverr_o``", "", "", "APB4 slave, as below"

Both streams use valid and ready. Once valid is high, it stays high and the
payload stays unchanged until ready is high in the same cycle. The sampler
keeps this rule on ``rsp_o`` and the requester must keep it on ``req_i``.

.. csv-table:: AXI4 read master
   :header: "Signal", "Direction", "Width", "Value or description"
   :widths: 18, 8, 10, 64

   "``arvalid_o``", "out", "1", "Read address valid"
   "``arready_i``", "in", "1", "Read address ready"
   "``arid_o``", "out", "log2(``num_read_ids``), at least 1", "Read ID, chosen by the sampler"
   "``araddr_o``", "out", "``addr_w``", "Line address, a multiple of 64"
   "``arlen_o``", "out", "8", "1 (two beats)"
   "``arsize_o``", "out", "3", "5 (32 bytes)"
   "``arburst_o``", "out", "2", "INCR"
   "``arlock_o``", "out", "1", "0"
   "``arcache_o``", "out", "4", "0b0010 (normal, non-cacheable, non-bufferable)"
   "``arprot_o``", "out", "3", "0"
   "``arqos_o``", "out", "4", "0"
   "``rvalid_i``", "in", "1", "Read data valid"
   "``rready_o``", "out", "1", "Read data ready, high whenever out of reset"
   "``rid_i``", "in", "log2(``num_read_ids``), at least 1", "Read ID"
   "``rdata_i``", "in", "256", "Read data, bytes 0 to 31 of the line on the first beat"
   "``rresp_i``", "in", "2", "Read response"
   "``rlast_i``", "in", "1", "Set on the second beat"

At most ``max_reads`` reads are outstanding. Reads with different IDs may
return in any order and their beats may interleave. Reads with one ID return
in the order they were issued, as AXI4 requires. ``EXOKAY`` is taken as
``OKAY``, and ``SLVERR`` or ``DECERR`` on either beat marks the line with an
error. A beat for an ID with no read outstanding, and ``RLAST`` on the wrong
beat, are protocol violations of the memory side. They are checked by
assertions in simulation and have no defined outcome.

.. csv-table:: APB4 slave
   :header: "Signal", "Direction", "Width", "Description"
   :widths: 18, 8, 10, 64

   "``psel_i``", "in", "1", "Select"
   "``penable_i``", "in", "1", "Enable (access phase)"
   "``pwrite_i``", "in", "1", "Write"
   "``paddr_i``", "in", "12", "Byte address"
   "``pwdata_i``", "in", "32", "Write data"
   "``pstrb_i``", "in", "4", "Write byte strobes"
   "``pprot_i``", "in", "3", "Protection type (ignored)"
   "``pready_o``", "out", "1", "Ready"
   "``prdata_o``", "out", "32", "Read data (zero outside a read access)"
   "``pslverr_o``", "out", "1", "Slave error (low outside an access)"

The request and response structs are the type parameters ``req_t`` and
``rsp_t`` of ``krl_smp_top``. Their defaults, ``krl_smp_req_t`` and
``krl_smp_rsp_t``, are defined in ``krl_smp_pkg``, and a replacement type must
have the same field names. Every size comes from the configuration struct
``krl_smp_cfg_t`` (parameter ``Cfg``).

.. csv-table:: Configuration (``krl_smp_cfg_t``)
   :header: "Field", "Default", "Meaning"
   :widths: 20, 10, 70

   "``num_slots``", "16", "Texture slots, a power of two from 1 to 16"
   "``num_lines``", "128", "Cached lines of 64 bytes, four tag banks of ``num_lines / 4``. A power of two from 4 to 128 and a multiple of 4 × ``num_ways``"
   "``num_ways``", "32", "Ways of each set in a tag bank, ``num_lines / 4`` for one set per bank"
   "``quad_depth``", "256", "Quads held between the tags and the data banks, from 2 to 65,535"
   "``num_read_ids``", "16", "AXI read IDs, a power of two, at most ``num_lines`` and below 128"
   "``max_reads``", "64", "Reads outstanding at most, from 1 to 255"
   "``rsp_depth``", "16", "Responses held in the output queue, from 1 to 255"
   "``addr_w``", "48", "Byte address width, at most 48"

Requests and responses
======================

.. csv-table:: Sample request (``krl_smp_req_t``)
   :header: "Field", "Width", "Format", "Meaning"
   :widths: 14, 8, 14, 64

   "``id``", "8", "", "Returned unchanged with the response"
   "``slot``", "4", "", "Texture slot, below ``num_slots``"
   "``u``, ``v``", "32", "FP32", "Coordinates, 0 to 1 spans the texture, any finite value"
   "``lod``", "14", "s5.8", "Mip level of the major axis"
   "``lod_minor``", "14", "s5.8", "Mip level of the minor axis"
   "``axis_u``, ``axis_v``", "16", "s1.14", "Major-axis direction in normalized texture coordinates"

An s5.8 value v stands for v/256 and an s1.14 value for v/16384, both two's
complement, exactly as Krump-LOD's hit response carries them. Only the low
log2(``num_slots``) bits of ``slot`` are used.

.. csv-table:: Sample response (``krl_smp_rsp_t``)
   :header: "Field", "Width", "Meaning"
   :widths: 14, 8, 78

   "``id``", "8", "The request's ``id``"
   "``status``", "2", "``KrlSmpStOk`` (0), ``KrlSmpStCoord`` (1), ``KrlSmpStSlot`` (2) or ``KrlSmpStFetch`` (3)"
   "``color``", "4 × 32", "FP32 channels, ``color[0]`` red to ``color[3]`` alpha, each in [0, 1]"

Responses are returned exactly once each, in the order the requests were
accepted. A request whose slot is disabled gets ``KrlSmpStSlot``. Otherwise a
request with a NaN or infinite ``u`` or ``v`` gets ``KrlSmpStCoord``. Neither
reads memory. A sample that reads a line marked with an error gets
``KrlSmpStFetch``. Every channel of a response whose status is not
``KrlSmpStOk`` is +0.0.

The probe generator issues one quad per clock and holds up to four requests
behind the sample it is expanding, so ``req_ready_o`` is low while those are
full, and while the pipeline is stalled behind a quad that cannot enter the
cache.

Textures
========

A slot holds the fields below, set through the registers. The register block
limits each field when it is written, and reads return the limited value.

.. csv-table:: Slot fields
   :header: "Field", "Values", "Meaning"
   :widths: 16, 22, 62

   "enable", "0 or 1", "Disabled slots answer with ``KrlSmpStSlot``"
   "base", "multiple of 64", "Byte address of level 0"
   "log2 width, log2 height", "0 to 12", "lw and lh, so W = 2^lw and H = 2^lh texels. Larger values are taken as 12."
   "levels", "1 to lmax", "Mip levels L, with lmax = max(lw, lh) + 1. Zero is taken as 1 and larger values as lmax."
   "format", "0 to 3", "R8, RG8, RGBA8 or RGBA8 sRGB"
   "wrap u, wrap v", "0 to 3", "Repeat, mirrored repeat, clamp to edge or clamp to border"
   "anisotropy", "0 to 4", "log2 of the maximum probe count, so 1 to 16 probes. Larger values are taken as 4."
   "mip filter", "0 or 1", "Nearest level, or linear between levels"

Level l has wl = max(0, lw − l) and hl = max(0, lh − l), so it is
W_l = 2^wl by H_l = 2^hl texels.

Memory layout
-------------

A texel has s bytes: 1 for R8, 2 for RG8 and 4 for the RGBA8 formats, with the
channels in the order R, G, B, A at increasing addresses. A level is stored as
64-byte tiles of 2^tw by 2^th texels: 8 × 8 for s = 1, 8 × 4 for s = 2 and
4 × 4 for s = 4. A level has 2^(max(0, wl − tw)) tiles across and
2^(max(0, hl − th)) down, so a level smaller than a tile fills one tile, with
the tile's texel layout. Tiles are stored in row-major order, and so are the
texels of a tile. Level 0 starts at the base, and every level starts at the
64-byte line after the last tile of the level before it.

Counting addresses in 64-byte lines, level l starts at line

    start_l = base / 64 + Σ_{i<l} 2^(max(0, lw − i − tw) + max(0, lh − i − th)),

and texel (x, y) of level l is at byte

    64 · (start_l + (y >> th) · 2^(max(0, wl − tw)) + (x >> tw)) + s · ((y mod 2^th) · 2^tw + (x mod 2^tw)).

Line addresses wrap modulo 2^(``addr_w`` − 6), so a texture that runs past
the top of the address space continues at address 0.

For example, a 4 × 2 RG8 texture with two levels at base 0x1000 has level 0
in the line at 0x1000 (texel (3, 1) at byte 0x1000 + 2 · (8 + 3) = 0x1016)
and level 1 in the line at 0x1040.

Filtering
=========

Every quantity below is an integer or an exact rational number, so the
result is defined to the bit. Division of integers is written ⌊a / b⌋,
rounded toward minus infinity, and a mod b is a − b · ⌊a / b⌋, which is never
negative for b > 0. Codes of ``lod``, ``lod_minor``, ``axis_u`` and ``axis_v``
are written with the same names.

Probe count and level
---------------------

The probe count is N = 2^n with

    n = min(anisotropy, ⌈(lod − lod_minor) / 256⌉), and n = 0 when lod ≤ lod_minor.

The probe level, in 1/256 of a level, is

    λp = min(max(lod_minor, lod − 256 · n, 0), 256 · (L − 1)).

With the linear mip filter, let l0 = ⌊λp / 256⌋ and f = λp mod 256. A probe
reads one quad at level l0 with weight 256 when f is zero, and otherwise a
quad at l0 with weight 256 − f followed by a quad at l0 + 1 with weight f.
With the nearest filter, a probe reads one quad at level ⌊(λp + 128) / 256⌋
with weight 256. Note that ``lod`` itself is never clamped, so a footprint
far larger than the texture keeps its probe spacing when its level is clamped.

The quads of a sample are issued in order, probe k = 0 to N − 1, the lower
level first. Probe k sits at c_k = 2k − (N − 1) half steps from the centre,
so c_k runs over −15 to 15 and is odd when N is even.

Probe step
----------

The step along the major axis is Δ = 2^(lod/256 − n) / √(W · H) · (axis_u,
axis_v) / 16384 in normalized coordinates. We form half of it in each
level's texels, as an integer count of 2^-16 texels, from one table of 256
entries

    T[j] = round(65536 · 2^(j / 256)), j = 0 to 255,

so T[0] = 65536 and T[128] = 92682 (√2). With S = lw + lh and h = S mod 2, let

    q = lod − 256 · n + 128 · h,  qi = ⌊q / 256⌋,  qf = q mod 256,

    E = qi − (S + h) / 2 − 15.

For level l, the half steps are

    step_u = sign(axis_u) · ⌊|axis_u| · T[qf] · 2^(E + wl)⌋,
    step_v = sign(axis_v) · ⌊|axis_v| · T[qf] · 2^(E + hl)⌋,

in 2^-16 texels of level l. The floor applies to the magnitude, so a step is
rounded toward zero, and a power of two below 2^0 shifts bits out. E + wl
lies between −63 and 23, so a step is below 2^55 in magnitude.

Position
--------

The centre is first reduced by the wrap mode, exactly, from the FP32 value of
u:

.. csv-table::
   :header: "Wrap mode", "Reduced coordinate u'"
   :widths: 30, 70

   "Repeat", "u − ⌊u⌋, in [0, 1)"
   "Mirrored repeat", "u mod 2, in [0, 2)"
   "Clamp to edge or border", "u clamped to [−1, 2]"

Then, for level l, the centre in 1/256 texels is X = ⌊u' · 2^(wl + 8)⌋ − 128
(that is u' · W_l − 1/2 rounded down to 1/256), and probe k is at

    P_k = 256 · X + c_k · step_u

in 2^-16 texels. For repeat, P_k is reduced modulo W_l · 2^16, and for
mirrored repeat modulo 2 · W_l · 2^16. The clamp modes keep P_k as it is. The
probe's position is then p = ⌊P_k / 256⌋ in 1/256 texels, its texel
x0 = ⌊p / 256⌋ and its fraction fx = p mod 256. The same steps with v, hl,
H_l and ``wrap v`` give y0 and fy. For example, a repeat texture 4096 wide
with u = 2^41 has u' = 0, X = −128 and, for one probe, P reduced to
2^28 − 2^15, so x0 = 4095 and fx = 128, and texels 4095 and 0 are blended
half and half.

Quad
----

The quad is the texels (xa, ya), (xb, ya), (xa, yb) and (xb, yb), with
weights (256 − fx)(256 − fy), fx(256 − fy), (256 − fx)fy and fx·fy. The
coordinates xa and xb come from x0 and x0 + 1 by the wrap mode:

.. csv-table::
   :header: "Wrap mode", "Texel for coordinate t"
   :widths: 30, 70

   "Repeat", "t mod W_l"
   "Mirrored repeat", "t' = t mod 2W_l, then t' if t' < W_l, else 2W_l − 1 − t'"
   "Clamp to edge", "t clamped to [0, W_l − 1]"
   "Clamp to border", "t if 0 ≤ t < W_l, otherwise the border texel"

The same rules give ya and yb from y0 with H_l. A border texel (in either
coordinate) has every channel zero and reads no memory.

Channels and the sample
-----------------------

Each texel gives four integer channel codes c and a scale C per channel:

.. csv-table::
   :header: "Format", "Codes (R, G, B, A)", "C of R, G, B", "C of A"
   :widths: 20, 40, 20, 20

   "R8", "(r, 0, 0, 255)", "255", "255"
   "RG8", "(r, g, 0, 255)", "255", "255"
   "RGBA8", "(r, g, b, a)", "255", "255"
   "RGBA8 sRGB", "(E[r], E[g], E[b], a)", "65536", "255"
   "Border texel", "(0, 0, 0, 0)", "as the format", "as the format"

The sRGB table is E[c] = round(65536 · L(c / 255)) for c = 0 to 255, with
L(x) = x / 12.92 for x ≤ 0.04045 and L(x) = ((x + 0.055) / 1.055)^2.4 above,
so E[0] = 0 and E[255] = 65536. No entry lies within 10^-6 of a rounding tie.

For each channel, the sample sums over its quads the quad's level weight
times the quad's bilinear sum Σ w · c over its four texels. This sum A is an
exact integer below 2^45, and the channel's value is A / (2^24 · N · C)
rounded once to the nearest FP32 number, ties to even. A value of 1.0 is
exactly 0x3F800000, and no result is subnormal.

Caching, sharing and errors
===========================

The sampler caches 64-byte lines. A line is cached under its address, its
texel size s and its tag bank, which is the parity (tile x mod 2, tile y mod 2)
of its tile in its level, and a copy is never fetched again while a quad waits
for it. The texel size is part of the key because the data banks split a line
by texel parity and where that puts a byte depends on s. A lookup of a line
that has been requested but not yet filled is a hit, and the quad waits in the
quad queue for the fill.
A quad that cannot allocate a line, because every way of the set is held by
queued quads, waits with every quad behind it until a way is released. Reads
keep being issued for the quads ahead of it, so progress only needs AXI read
data to keep arriving.

Two slots may overlap in memory. A line address can then be cached more than
once, in different tag banks or for different texel sizes, and every copy
holds the bytes that were read, so no sample sees corrupted data.

.. csv-table:: Requests that meet on one line or register
   :header: "Case", "Outcome"
   :widths: 35, 65

   "Quads of different samples read one line", "Each reads the same cached data. Whether the second finds the line present, pending or evicted and refetched is timing, and its result is the same."
   "Invalidate (CTRL bit 0)", "Every cached line, present or pending, becomes stale at once and never hits again. A stale line is freed when the last queued quad that uses it has read it. A sample accepted in the cycle in which the invalidate write completes, or later, reads only lines requested after that cycle. A sample accepted earlier may read old or new data, each quad's read of a line on its own."
   "Fetch error on a line", "Every queued quad that uses the line gets the error, so each of their samples returns ``KrlSmpStFetch`` with zero channels. A quad that looks the line up after the error beat has been accepted may either share the failed line (and get the error) or read the line again from memory."
   "Slot write", "A sample accepted in the cycle in which the write completes uses the slot's old fields, and one accepted later uses the new fields. The base spans two registers, so a slot should be disabled while its base is rewritten."
   "Fetch error and a zero weight", "A texel whose weight is zero is still read, so an error on its line is reported."

Registers
=========

The APB4 slave has no wait states once ``pready_o`` is high. An access to an
address not listed below, or with ``paddr_i[1:0]`` not zero, completes with
``pslverr_o`` set and has no effect. Writes to read-write registers update
only the bytes whose ``pstrb_i`` bit is set. In write-only and write-1-to-clear
registers a byte whose strobe is clear is taken as zero, so writing 1 to
``CTRL`` with ``pstrb_i`` zero does not invalidate. Writes to read-only registers are
ignored without error, and reads of write-only registers return zero without
error. ``pprot_i`` is ignored. Bits not listed read as zero.

.. csv-table::
   :header: "Offset", "Name", "Access", "Bits", "Reset", "Description"
   :widths: 12, 14, 8, 8, 10, 48

   "0x000", "ID", "RO", "31:0", "0x534D5001", "Block identifier"
   "0x004", "SIZES", "RO", "31:0", "from ``Cfg``", "Bits 7:0 ``num_lines`` / 4, 15:8 ``num_ways``, 23:16 ``num_slots``, 31:24 ``max_reads``"
   "0x008", "QUEUES", "RO", "31:0", "from ``Cfg``", "Bits 15:0 ``quad_depth``, 23:16 ``num_read_ids``, 31:24 ``rsp_depth``"
   "0x00C", "CTRL", "WO", "0", "", "Writing 1 to bit 0 invalidates every cached line"
   "0x010", "STATUS", "RW1C", "2:0", "0", "Bit 0 coordinate, bit 1 slot and bit 2 fetch error. A bit is set when a response with that status is accepted. Writing 1 clears it, but a response in the cycle in which the write completes leaves the bit set."
   "0x020", "SAMPLES", "RW", "31:0", "0", "Requests accepted"
   "0x024", "QUADS", "RW", "31:0", "0", "Quads issued, one for a screened request"
   "0x028", "LOOKUPS", "RW", "31:0", "0", "Lines looked up, one per distinct line of each quad"
   "0x02C", "MISSES", "RW", "31:0", "0", "Lines allocated, each one read from memory"
   "0x100 + 16k", "SLOT_k_CTRL", "RW", "25:0", "0", "Slot k fields, below"
   "0x104 + 16k", "SLOT_k_BASE_LO", "RW", "31:6", "0", "Slot k base address bits 31:6"
   "0x108 + 16k", "SLOT_k_BASE_HI", "RW", "15:0", "0", "Slot k base address bits 47:32 (bits at and above ``addr_w`` read zero)"

The counters saturate at 2^32 − 1. A sample's counts are all made before its
response is valid. Any write clears a counter, and the clear wins over a count
in the same cycle. A slot register of a slot at or above ``num_slots`` is
unmapped.

.. csv-table:: SLOT_k_CTRL fields
   :header: "Bits", "Field", "Values"
   :widths: 12, 24, 64

   "0", "enable", "1 enables the slot"
   "7:4", "log2 width", "0 to 12"
   "11:8", "log2 height", "0 to 12"
   "15:12", "levels", "1 to max(log2 width, log2 height) + 1"
   "17:16", "format", "0 R8, 1 RG8, 2 RGBA8, 3 RGBA8 sRGB"
   "19:18", "wrap u", "0 repeat, 1 mirrored repeat, 2 clamp to edge, 3 clamp to border"
   "21:20", "wrap v", "as wrap u"
   "24:22", "anisotropy", "log2 of the maximum probe count, 0 to 4"
   "25", "mip filter", "0 nearest, 1 linear"

A write of SLOT_k_CTRL limits the fields as the slot table above says, after
the strobed bytes are merged, so the limit of ``levels`` uses the written
sizes.

Performance
===========

.. csv-table::
   :header: "Figure", "Specification"
   :widths: 40, 60

   "Quads", "One per clock, with AXI read latency uniform over 50 to 200 cycles and 90% or more of line lookups hitting"
   "Samples", "One per clock bilinear, one every two clocks trilinear, one every 2N clocks with N trilinear probes, at the quad rate"
   "Latency", "40 cycles or less from the request handshake to the response handshake for an isotropic sample whose lines are all cached, with ``rsp_ready_i`` high"
   "Clock", "400 MHz on ASAP7"
