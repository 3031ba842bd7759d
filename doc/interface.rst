=====================
Krump-LOD interface
=====================

Krump-LOD sits beside a shader cluster's traversal unit and computes, for every
ray-triangle hit, the texture mip level λ and the outgoing ray cone. The
traversal unit sends each hit with its cone, its direction and the three vertex
positions. We fetch the triangle's attribute record and the texture's
descriptor from memory, compute λ, and return the result to the texture unit
in per-warp order. This page is the contract seen at the ports and registers.
Every value the testbench checks is given here.

Clock and reset
===============

There is one clock, ``clk_i`` (400 MHz), and one active-low reset, ``rst_ni``.
The reset is asserted asynchronously and must be released synchronously to
``clk_i``. The APB port runs on the same clock and reset, so the block has a
single reset domain.

While ``rst_ni`` is low no port accepts a transfer, no read is issued and no
response is offered: ``hit_req_ready_o``, ``query_ready_o``, ``pready_o``,
``hit_rsp_valid_o``, ``query_rsp_valid_o`` and the ``rready`` and ``arvalid``
outputs of both AXI masters are low. The two response valids stay low until a
response is ready. Reset drops every hit in
flight. Tags, outstanding reads, descriptor cache contents, queued responses
and register values are discarded, and the registers return to their reset
values. The traversal unit, the texture unit and the AXI interconnect must be
reset together with the block, because AXI reads that are outstanding at reset
are never completed on our side.

Every ready and valid that the block drives is formed from flops alone, so
the reset input never reaches a port through logic. The ready flops are
cleared by reset and set by the first rising edge of ``clk_i`` at which
``rst_ni`` is high. The readies are therefore still low in the first cycle
after reset and high from the second. Counting the first cycle after reset as
cycle 0, the ports open as follows.

.. csv-table::
   :header: "Cycle after reset", "``hit_req_ready_o``", "``query_ready_o``, ``pready_o``, both ``rready``"
   :widths: 20, 40, 40

   "0", "low", "low"
   "1", "low (odd cycle)", "high"
   "2", "high, unless no tag is free or the cache holds a lookup", "high"

A transfer presented in cycle 0 is held off by its ready and accepted later,
never lost. A hit presented in cycle 0 is accepted in cycle 2 at the earliest.
An APB access whose setup phase is in cycle 0 completes normally, with
``pready_o`` high in its access phase. An access already in its access phase
in cycle 0 sees one wait state. No other state needs an initialization
sequence.

Ports
=====

.. csv-table::
   :header: "Port", "Direction", "Width", "Description"
   :widths: 22, 8, 12, 58

   "``clk_i``", "in", "1", "Clock"
   "``rst_ni``", "in", "1", "Asynchronous reset, active low"
   "``hit_req_valid_i``", "in", "1", "Hit request valid"
   "``hit_req_ready_o``", "out", "1", "Hit request ready (high on even cycles only, see below)"
   "``hit_req_i``", "in", "``hit_req_t``", "Hit request"
   "``hit_rsp_valid_o``", "out", "1", "Hit response valid"
   "``hit_rsp_ready_i``", "in", "1", "Texture unit ready"
   "``hit_rsp_o``", "out", "``hit_rsp_t``", "Hit response"
   "``query_valid_i``", "in", "1", "LOD query valid"
   "``query_ready_o``", "out", "1", "LOD query ready"
   "``query_req_i``", "in", "``query_req_t``", "LOD query"
   "``query_rsp_valid_o``", "out", "1", "LOD answer valid (no backpressure)"
   "``query_rsp_o``", "out", "``query_rsp_t``", "LOD answer"

The two AXI4 read masters have the same signals, with the prefix ``attr_``
for attribute records and ``desc_`` for texture descriptors. They differ only
in the ID width. The write channels are not present.

.. csv-table:: AXI4 read master signals
   :header: "Signal", "Direction", "Width", "Description"
   :widths: 22, 8, 12, 58

   "``*_arvalid_o``", "out", "1", "Read address valid"
   "``*_arready_i``", "in", "1", "Read address ready"
   "``*_arid_o``", "out", "4 (``attr_``), 6 (``desc_``)", "Read ID"
   "``*_araddr_o``", "out", "48", "Byte address"
   "``*_arlen_o``", "out", "8", "Burst length minus one"
   "``*_arsize_o``", "out", "3", "Beat size, log2 of bytes"
   "``*_arburst_o``", "out", "2", "Burst type"
   "``*_arlock_o``", "out", "1", "Lock type"
   "``*_arcache_o``", "out", "4", "Memory type"
   "``*_arprot_o``", "out", "3", "Protection type"
   "``*_arqos_o``", "out", "4", "Quality of service"
   "``*_rvalid_i``", "in", "1", "Read data valid"
   "``*_rready_o``", "out", "1", "Read data ready"
   "``*_rid_i``", "in", "4 (``attr_``), 6 (``desc_``)", "Read ID"
   "``*_rdata_i``", "in", "256", "Read data"
   "``*_rresp_i``", "in", "2", "Read response"
   "``*_rlast_i``", "in", "1", "Last beat of the burst"

.. csv-table:: APB4 slave signals
   :header: "Signal", "Direction", "Width", "Description"
   :widths: 22, 8, 12, 58

   "``psel_i``", "in", "1", "Select"
   "``penable_i``", "in", "1", "Enable (access phase)"
   "``pwrite_i``", "in", "1", "Write"
   "``paddr_i``", "in", "12", "Byte address"
   "``pwdata_i``", "in", "32", "Write data"
   "``pstrb_i``", "in", "4", "Write byte strobes"
   "``pprot_i``", "in", "3", "Protection type (ignored)"
   "``pready_o``", "out", "1", "Ready"
   "``prdata_o``", "out", "32", "Read data (zero except in the access phase of a read)"
   "``pslverr_o``", "out", "1", "Slave error (low except in the access phase of a transfer)"

The request and response structs are type parameters of ``krl_top``
(``hit_req_t``, ``hit_rsp_t``, ``query_req_t``, ``query_rsp_t``). Their default
types are defined in ``krl_pkg`` and a replacement type must have the same
field names. All sizes come from the configuration struct ``krl_cfg_t``
(parameter ``Cfg``).

.. csv-table:: Configuration (``krl_cfg_t``)
   :header: "Field", "Default", "Meaning"
   :widths: 22, 10, 68

   "``num_tags``", "128", "Tags, one per hit between acceptance and the output queue"
   "``num_warps``", "32", "Ordering domains, a power of two from 2 to 32"
   "``num_attr_ids``", "16", "AXI IDs on the attribute port"
   "``num_desc_entries``", "64", "Descriptor cache entries (also the descriptor port's ID count)"
   "``num_groups``", "64", "LOD groups"
   "``num_levels``", "16", "Levels per LOD group"
   "``en_aniso``", "1", "Anisotropic footprint output"
   "``en_curvature``", "1", "Curvature spread term in the outgoing cone"
   "``en_gate``", "1", "Geometry-LOD gate"

Each switch removes its logic and its special-function lanes when it is
clear. A build is selected with the ``KRL_CFG`` define of ``krl_top``, for
example ``krl_cfg_features(0, 0, 0)`` for the minimal build. The default has
every feature.

Elaboration of ``krl_top`` stops with an error unless ``num_warps`` is a power
of two from 2 to 32. A hit's ordering domain is the low log2(``num_warps``)
bits of its warp, so in the default build every warp is its own domain. Every
value of the 5-bit ``warp`` field is accepted in every build. In a build with
fewer warps, the hits of one domain are returned in the order they were
accepted, which keeps the order within every warp, and the response still
carries the request's full warp. For example, with 4 warps the warps 1, 5, 9
and so on up to 29 share one domain.

Number formats
==============

.. csv-table::
   :header: "Name", "Format", "Bits", "Use"
   :widths: 16, 30, 8, 46

   "FP32", "IEEE 754 binary32", "32", "Every geometric input and the outgoing cone"
   "λ", "signed 5.8 fixed point, two's complement", "14", "``lod``, ``lod_minor``, bias, clamps, n·d clamp"
   "log", "signed 10.20 fixed point", "31", "Internal log2 values"

An s5.8 value v stands for v/256, so 0x0100 is 1.0, 0x3f00 is -1.0 and the
range is -32.0 (0x2000) to 31.99609375 (0x1fff).

Hit request
===========

A request is transferred when ``hit_req_valid_i`` and ``hit_req_ready_o`` are
both high. The traversal unit must hold a request stable until it is accepted.
``hit_req_ready_o`` is high only on even cycles (counted from the first cycle
after reset), so at most one hit is accepted every two clocks. Ready is also
low while no tag is free or while the descriptor cache cannot take a lookup.

Ready is also held low to make room for hits that waited for a descriptor fill
or carry an error status. While such hits are ready at the heads of their
ordering domains, they get at least one dispatch slot in five, unless the other
hits need those slots to meet the latency limit below. How soon ready is held
low for them depends on the number of tags in use, that is, of hits accepted
whose responses have not yet entered the response queue, which holds at most
three. Each rule below counts the tags in use in the dispatch slot that
completes its run:

* When they have been held back for 16 cycles in a row, and again after every
  further 64 cycles, ready is low in the next even cycle if fewer than 64 tags
  are in use.
* When they have been held back for at least 128 cycles in a row and fewer
  than 64 tags are in use, or for 4,096 cycles in a row (2,048 dispatch slots)
  however many are in use, ready stays low until every such hit at the head
  of its domain has been dispatched, which takes at most 256 cycles.

Ready is never held low this way while no such hit waits, and hits already
accepted keep their latency limit while it is low. At one hit every two clocks
the number of tags in use is half the mean time in cycles from acceptance to
the response queue. With read latencies uniform over 50 to 200 cycles more than
64 tags are in use while hits keep arriving, and the gaps that such reads leave
in the R channel serve the held-back hits, so ready is not held low for them.
Reads of one short latency keep fewer tags in use, and there ready is held low
for single slots.

.. csv-table:: ``krl_hit_req_t``
   :header: "Field", "Bits", "Meaning"
   :widths: 14, 8, 78

   "``warp``", "5", "Warp, whose low bits select the ordering domain of the response"
   "``lane``", "5", "Lane, returned unchanged"
   "``secondary``", "1", "The ray spawns a secondary ray, so the outgoing cone is returned"
   "``tex_id``", "16", "Texture whose descriptor is looked up"
   "``rec_addr``", "48", "Byte address of the 64-byte attribute record (bits 5:0 are ignored)"
   "``w``", "32", "Cone width at the ray origin, FP32, signed"
   "``gamma``", "32", "Cone spread angle γ, FP32, signed"
   "``t``", "32", "Hit distance, FP32"
   "``dir[2:0]``", "96", "Ray direction d (x, y, z), FP32, need not be normalized"
   "``pos[2:0][2:0]``", "288", "Vertex positions p0, p1, p2 (``pos[k][0]`` is the x of vertex k), FP32"

Hit response
============

A response is transferred when ``hit_rsp_valid_o`` and ``hit_rsp_ready_i`` are
both high. The block holds the response stable while ready is low and can
return one response per clock. A hit's tag is freed as its response enters
the three-deep output queue, so up to 131 hits can be accepted and not yet
returned.

.. csv-table:: ``krl_hit_rsp_t``
   :header: "Field", "Bits", "Meaning"
   :widths: 14, 8, 78

   "``warp``", "5", "Request's warp"
   "``lane``", "5", "Request's lane"
   "``status``", "4", "Status code (table below)"
   "``lod``", "14", "λ, s5.8"
   "``lod_minor``", "14", "λ of the minor axis, s5.8 (anisotropic footprint)"
   "``axis_u``, ``axis_v``", "16 each", "Major-axis direction in texture space, s1.14 (anisotropic footprint)"
   "``w_out``", "32", "Outgoing cone width, FP32"
   "``gamma_out``", "32", "Outgoing cone spread angle, FP32"

.. csv-table:: Status codes, in priority order
   :header: "Code", "Name", "Cause"
   :widths: 8, 20, 72

   "0x8", "``KrlStErrNan``", "A NaN in any FP32 field of the request"
   "0x9", "``KrlStErrInf``", "An infinity in any FP32 field of the request"
   "0xA", "``KrlStErrZeroDir``", "Direction is zero in all three components after flushing"
   "0xB", "``KrlStErrFetch``", "SLVERR or DECERR on either beat of the attribute read"
   "0xC", "``KrlStErrDesc``", "SLVERR or DECERR on the descriptor fill that served this hit"
   "0xD", "``KrlStErrRecord``", "A NaN or infinity among the six UV values of the record"
   "0x1", "``KrlStWorldDegen``", "The world-space cross product c is zero, or c·c is below 2^-126"
   "0x2", "``KrlStUvDegen``", "The texture-space cross product A_uv is zero, or \|A_uv\| is below 2^-126"
   "0x0", "``KrlStOk``", "None of the above"

When several causes apply, the first one in the table is reported. Codes with
bit 3 set are errors.

Memory formats
==============

Attribute records are 64 bytes, 64-byte aligned, little-endian, and read as one
INCR burst of two 32-byte beats. Word j sits at byte 4j, so beat 0 carries
words 0 to 7 in ``RDATA[32j+31:32j]`` and beat 1 carries words 8 to 15.

.. csv-table:: Attribute record
   :header: "Word", "Content"
   :widths: 12, 88

   "0, 1", "u0, v0 (FP32)"
   "2, 3", "u1, v1 (FP32)"
   "4, 5", "u2, v2 (FP32)"
   "6, 7, 8", "Octahedral vertex normals n0, n1, n2: bits 15:0 x and bits 31:16 y, snorm16"
   "9 to 15", "Reserved, ignored"

Texture descriptors are 32 bytes at ``DESC_BASE`` + tex_id × 32, modulo 2^48,
and read as a single beat. Word 0 holds ``width − 1`` in bits 15:0 and
``height − 1`` in bits 31:16, so a texture can be 1 to 65536 texels wide and
high. Words 1 to 7 are ignored.

Hit results
===========

Screening
---------

Every FP32 field of the request and the six UV values of the record are
screened first. A denormal (exponent zero, mantissa non-zero) is flushed to a
zero of the same sign, and everything below works on the flushed values. A hit
whose request carries a NaN, an infinity or a zero direction sends neither an
attribute read nor a descriptor lookup. It still takes its place in its warp's
order and returns exactly once with its error status.

λ
-

Let L be log2, with L(0) = −∞. From the request and the record we form

* the cone width at the hit, w_hit = w + γ·t (signed, rounded once to 24
  significant bits with no exponent limit, and a rounded result below 2^-126
  flushed to a zero of the same sign),
* e1 = p1 − p0, e2 = p2 − p0 and c = e1 × e2, so \|c\| is twice the world area,
* cc = c·c, cd = c·d and dd = d·d, so \|n·d\| = \|cd\| / sqrt(cc·dd). Before cd
  and dd are formed, d is scaled by a power of two so that its largest
  component lies in [1, 2). No result depends on the scale of d. A component
  more than 126 binades below the largest then counts as zero,
* du1 = u1 − u0, dv1 = v1 − v0, du2 = u2 − u0, dv2 = v2 − v0 and
  A_uv = du1·dv2 − du2·dv1, twice the texel area in normalized coordinates,
* W and H from the descriptor.

The components of c and the values cc, cd, dd and A_uv are each rounded once
to 24 significant bits with no exponent limit, so they keep their value
however far they leave the FP32 range. A world area counts as zero when cc is below 2^-126, and a UV area when
\|A_uv\| is below 2^-126 (see the status table).

The n·d term is clamped from below by the ``ND_CLAMP`` register (held as a log)::

   nd = max(L|cd| − L(cc)/2 − L(dd)/2, nd_clamp)
   x  = L|w_hit| − nd + L|A_uv|/2 − L(cc)/4 + L(W·H)/2 + lod_bias

and the returned value is ``lod = clamp(round(x))``. Here round(x) is
floor(256·x + 1/2)/256 after x is saturated to the s5.8 range, and
clamp(v) = min(max(v, lod_min), lod_max), so ``LOD_MAX`` wins if software sets
``LOD_MIN`` above it. This is the usual ray-cone formula
λ = L\|w_hit\| − L\|n·d\| + ½L(texel area / world area) + ½L(W·H) + bias with both
areas doubled, so the factor of two cancels.

.. csv-table:: λ in special cases
   :header: "Case", "``lod``"
   :widths: 50, 50

   "Error status", "``LOD_MAX``"
   "``KrlStWorldDegen`` (world area zero)", "``LOD_MAX``"
   "``KrlStUvDegen`` (UV area zero)", "min(``LOD_MIN``, ``LOD_MAX``)"
   "w_hit = 0 (the cone at its focus)", "min(``LOD_MIN``, ``LOD_MAX``)"
   "cd = 0 (ray in the triangle's plane)", "formula with nd = nd_clamp"
   "\|n·d\| below the clamp (grazing)", "formula with nd = nd_clamp"

A cone that has passed through its focus after a concave reflection has
w_hit < 0. λ uses \|w_hit\|, so the footprint grows again past the focus.

Outgoing cone
-------------

For a hit whose request has ``secondary`` set and whose status is not an
error, ``w_out`` = w_hit rounded to FP32 (signed, ±infinity when \|w_hit\|
reaches 2^128, and +0.0 when w + γ·t is exactly zero) and ``gamma_out`` =
γ + 2·κ·w_hit rounded to FP32, where κ is the curvature estimate below. In
a build without the curvature term κ = 0, so ``gamma_out`` = γ. For every
other hit both fields are +0.0. Widths are signed throughout, so a reflected
cone that focuses has ``w_out`` of one sign and, after its focus, w_hit of the
other.

The curvature estimate uses the vertex normals of the record. Each normal is
stored in octahedral form as two snorm16 values x and y (bits 15:0 and 31:16).
It is decoded as

* f_x = max(x/32767, −1) and f_y = max(y/32767, −1),
* n = (f_x, f_y, 1 − \|f_x\| − \|f_y\|),
* if n_z < 0, n_x = (1 − \|f_y\|)·s(f_x) and n_y = (1 − \|f_x\|)·s(f_y), with
  s(v) = +1 for v ≥ 0 and −1 otherwise,
* n̂ = n / \|n\|.

The decoded vector is never zero, so every normal is usable. With the exact
edges e1 and e2,

* q1 = 2·e1 − e2 and q2 = 2·e2 − e1,
* N = (n̂1 − n̂0)·q1 + (n̂2 − n̂0)·q2,
* D = \|e1\|² + \|e2\|² + \|e2 − e1\|²,
* κ0 = N / D, and κ0 = 0 when D = 0,
* κ = −κ0 when (n̂0 + n̂1 + n̂2)·d > 0, otherwise κ = κ0.

This is the sum over the three edges of Δn·Δp divided by the sum of \|Δp\|²,
rewritten so that equal normals give exactly N = 0 wherever the triangle
lies. For a triangle on a sphere of radius R with normals pointing out of the
sphere, κ = 1/R when the ray hits the outside (a convex mirror, the cone
spreads) and κ = −1/R when it hits the inside (a concave mirror, a parallel
cone focuses at R/2).

``gamma_out`` must be within 2^-16 × (\|γ\| + 2·\|w_hit\|·K) + 2^-126 of the
float64 value, where K = (\|n̂1 − n̂0\|·\|q1\| + \|n̂2 − n̂0\|·\|q2\|) / D bounds the
cancellation in N, and w_hit is the unlimited value above. A result whose
magnitude reaches 2^128 is ±infinity and one below 2^-126 is a zero of its
sign, so ``gamma_out`` may be ±infinity only where the float64 value plus the
bound reaches 2^128·(1 − 2^-25). Equal normals must give ``gamma_out`` = γ exactly, bit for
bit after flushing, so a zero keeps its sign.

The sign of κ is not fixed close to the threshold of the side test. Where
\|(n̂0 + n̂1 + n̂2)·d\| ≤ 3·2^-16·\|d\|, ``gamma_out`` may instead be within
the same bound of γ − 2·κ·w_hit, the value with the other sign. The block
takes the sign from a sum that is good to about 2^-20 of this scale, so its
choice can differ from the float64 one only inside the band.

Anisotropic footprint
---------------------

In builds with the anisotropic footprint, the minor axis drops the
elongation of the footprint by 1/\|n·d\|, limited to a ratio of 16:1::

   lod_minor = clamp(round(x + max(nd, −4)))

with x and nd as in the λ formula. The major-axis direction is the image in
normalized texture coordinates (u, v) of the ray direction projected onto the
triangle's plane, as a unit vector in s1.14 (``axis_u``, ``axis_v``, 0x4000 is
1.0). With B1 = (d·e1)(e2·e2) − (d·e2)(e1·e2) and
B2 = (d·e2)(e1·e1) − (d·e1)(e1·e2), the direction is

   a = (du1·B1 + du2·B2, dv1·B1 + dv2·B2) / \|…\|.

When the projected direction or its image is zero (the ray meets the triangle
straight on, or the UV map is degenerate), the axis is (1.0, 0). For a
texture that is not square, a sampler scales the direction by W and H. Each
component must be within 2^-10 of the exact value wherever \|d projected\| is
at least 2^-10·\|d\| and a float64 evaluation is within 2^-12 of it, and the
vector must have unit length within 2^-10 everywhere.

On ``KrlStWorldDegen`` and ``KrlStUvDegen`` the footprint has no shape, so
``lod_minor`` equals ``lod`` and the axis is (1.0, 0). In builds without the
anisotropic footprint, ``lod_minor`` equals ``lod`` and the axis is zero. On
an error status ``lod_minor`` is ``LOD_MAX`` and the axis is zero.

Accuracy and invariants
-----------------------

The reference is the formula above evaluated in float64 from the flushed FP32
inputs. Inside the accuracy range (\|w_hit\| from 2^-20 to 2^10, \|n·d\| at least
2^-10, world and UV areas from 2^-30 to 2^20, and λ not clamped) the returned
``lod`` must be within 1/64 of clamp(x) on at least 99.99% of random hits and
within 1/16 on every hit. ``lod_minor`` is held to the same bounds against
clamp(x + max(nd, −4)). ``w_out`` is within one FP32 ulp of the float64
w + γ·t, a result in the denormal range is flushed to zero, and one whose
rounding reaches 2^128 is ±infinity. ``gamma_out``
is exact wherever the curvature term does not apply, and is otherwise held to
the bound given under Outgoing cone.

λ never decreases as \|w_hit\| grows with the other inputs fixed. The
requirements word this invariant "as \|w\| grows". The two agree for every
cone that has not passed its focus (w and γ·t of the same sign), but past the
focus the formula itself makes λ fall as \|w\| grows, because \|w_hit\|
shrinks towards zero. For example with γ·t = −0.5, raising w from 0.25 to 0.5
moves w_hit from −0.25 to 0 and λ to ``LOD_MIN``. We therefore state and test
the invariant on \|w_hit\|.

Ordering and shared resources
=============================

.. csv-table::
   :header: "Requests meeting on", "Outcome"
   :widths: 28, 72

   "One ordering domain", "Responses leave in the order the hits were accepted."
   "Different ordering domains", "Order is free."
   "One tag", "Not visible at the ports. A tag is reused only after its response has entered the reorder buffer's output queue."
   "One texture ID", "Lookups to a texture whose fill is pending wait for that fill and share it. Hits of one texture see the same descriptor unless an invalidate or base write comes between them. A failed fill is not kept. The hits waiting on it get ``KrlStErrDesc``, and a hit of the texture accepted in the cycle before the handshake of the failing R beat, or later, starts a new fill."
   "One descriptor cache entry", "An entry is never refilled while any hit is waiting on it or will still read it."
   "One attribute AXI ID", "ID = tag mod 16. Reads of one ID return in order, as AXI requires. Different IDs may return in any order, with beats interleaved."
   "One register", "APB accesses are serial. A register write takes effect for every hit accepted after the write completes. Hits accepted earlier may see the old or the new value."
   "Invalidate or base write against lookups", "Takes effect for every lookup of a hit accepted after the write completes. A hit accepted earlier may get the old or the new descriptor, but never another texture's descriptor."
   "Base write against a fill being allocated", "An entry allocated in the cycle the base write completes has its fill address formed from the old base, so it is marked stale with every other entry. Its fill completes and serves only the hits that were already waiting on it."

AXI read masters
================

Both masters drive the AR channel and accept the R channel only. ``RREADY`` is
high from the second cycle after reset on, because every read has its storage
reserved before it is issued. ``ARLOCK`` is 0, ``ARCACHE`` is 0b0010 (normal,
non-cacheable), ``ARPROT`` is 0 and ``ARQOS`` is 0.

.. csv-table::
   :header: "", "Attribute port", "Descriptor port"
   :widths: 20, 40, 40

   "``ARID``", "tag mod 16 (4 bits)", "cache entry index (6 bits)"
   "``ARADDR``", "record address, 64-byte aligned", "``DESC_BASE`` + tex_id × 32, modulo 2^48"
   "``ARLEN``, ``ARSIZE``", "1, 5 (two 32-byte beats)", "0, 5 (one 32-byte beat)"
   "``ARBURST``", "INCR", "INCR"
   "Outstanding", "up to 128 (one per tag)", "up to 64 (one per entry)"
   "Errors", "SLVERR or DECERR on either beat gives ``KrlStErrFetch``", "SLVERR or DECERR gives ``KrlStErrDesc`` to every hit waiting on the fill"

``RLAST`` must be set on the second beat of an attribute burst and on the only
beat of a descriptor read. ``EXOKAY`` is treated as ``OKAY``.

Registers
=========

The APB4 slave has no wait states once ``pready_o`` is high, from the second
cycle after reset on. An access to an address not listed below, or with
``paddr_i[1:0]`` not zero, completes with ``pslverr_o`` set and has no effect.
Writes to read-write registers update only the bytes whose ``pstrb_i`` bit is
set. Writes to read-only registers are ignored without error, and reads of
write-only registers return zero without error. ``pprot_i`` is ignored. Bits
not listed read as zero.

.. csv-table::
   :header: "Offset", "Name", "Access", "Bits", "Reset", "Description"
   :widths: 8, 16, 8, 10, 12, 46

   "0x000", "ID", "RO", "31:0", "0x4B524C01", "Block identifier"
   "0x004", "FEATURES", "RO", "2:0", "from ``Cfg``", "Bit 0 ``en_aniso``, bit 1 ``en_curvature``, bit 2 ``en_gate``"
   "0x010", "LOD_BIAS", "RW", "13:0", "0x0000", "λ bias, s5.8"
   "0x014", "LOD_MIN", "RW", "13:0", "0x2000", "Lower λ clamp, s5.8 (−32.0)"
   "0x018", "LOD_MAX", "RW", "13:0", "0x1FFF", "Upper λ clamp, s5.8 (31.99609375)"
   "0x01C", "ND_CLAMP", "RW", "13:0", "0x3600", "log2 of the smallest \|n·d\|, s5.8 (−10.0)"
   "0x020", "DESC_BASE_LO", "RW", "31:5", "0", "Descriptor table address bits 31:5"
   "0x024", "DESC_BASE_HI", "RW", "15:0", "0", "Descriptor table address bits 47:32"
   "0x028", "INVALIDATE", "WO", "31, 15:0", "", "Bit 31 invalidates every entry, otherwise bits 15:0 name the texture. Unstrobed bytes are taken as zero."
   "0x030", "STATUS", "RW1C", "8:0", "0", "Sticky bit k is set by every count of kind k. Writing 1 in a strobed byte clears the bit, but a count of kind k in the cycle the write completes leaves bit k set."
   "0x040 + 4k (k = 0 to 8)", "COUNT_k", "RW", "31:0", "0", "Saturating count of kind k. Any write, whatever its strobes, clears it, and the clear wins over a count in the same cycle."

.. csv-table:: Kinds counted by STATUS and COUNT_k
   :header: "k", "Kind"
   :widths: 8, 92

   "0", "``KrlStErrNan``"
   "1", "``KrlStErrInf``"
   "2", "``KrlStErrZeroDir``"
   "3", "``KrlStErrFetch``"
   "4", "``KrlStErrDesc``"
   "5", "``KrlStErrRecord``"
   "6", "``KrlStWorldDegen``"
   "7", "``KrlStUvDegen``"
   "8", "LOD query answered with a status other than OK"

A hit is counted in the cycle its result is written into the reorder buffer,
not when its response is transferred. The count does not wait for
``hit_rsp_ready_i`` or for older hits of the same warp, and it always comes
before the response is valid at the hit response port. For example, with
``hit_rsp_ready_i`` held low, a hit with a NaN input sets ``STATUS`` bit 0 and
``COUNT_0`` reads 1 while its response is still held in the block. Once a
response has been transferred, its kind is therefore already in ``STATUS`` and
``COUNT_k``. A query is counted in the cycle its answer is valid. A read sees a
count when its access phase is in a cycle after the one in which the count is
made.

A write to ``DESC_BASE_LO`` or ``DESC_BASE_HI`` marks every cached descriptor
stale, so software changes the 48-bit base with two writes and the cache
refills from the final base. A write to ``INVALIDATE`` marks the named
texture's entries (or every entry) stale. A stale entry matches no later
lookup. It keeps serving the hits already waiting on it and is freed when the
last of them has read it.

The geometry-LOD gate's registers are listed with the gate below.

LOD query
=========

At a BVH node tagged with an LOD group, the traversal unit asks which level of
the group's clustered mesh to traverse. The answer depends only on the query
and the group's registers, so it comes back at a fixed latency of
12 cycles (``GateLatency`` in ``krl_pkg``), one query per clock, with no
backpressure. A query accepted in cycle n has its answer valid in cycle
n + 12. ``query_ready_o`` is high from the second cycle after reset on.

.. csv-table:: ``krl_query_req_t``
   :header: "Field", "Bits", "Meaning"
   :widths: 14, 8, 78

   "``qid``", "8", "Query ID, returned unchanged"
   "``group``", "6", "LOD group"
   "``w``, ``gamma``", "32 each", "Ray cone, FP32"
   "``t``", "32", "Entry distance of the node, FP32"

.. csv-table:: ``krl_query_rsp_t``
   :header: "Field", "Bits", "Meaning"
   :widths: 14, 8, 78

   "``qid``", "8", "Query ID"
   "``level``", "4", "Chosen level, 0 is the finest"
   "``status``", "2", "0 OK, 2 NaN input, 3 infinite input (1 is reserved)"

Each group g has a budget b (``GROUP_BUDGET[g]``, FP32), a level count n
(``GROUP_LEVELS[g]``, 0 to 16) and a table of level errors e_0 to e_15 (FP32),
written through the table window. The gate forms the cone width at the node,
width = \|w + γ·t\| with one FP32 rounding, and level L passes when

   e_L × \|b\| < width (strictly), for L < n.

The answer is the highest passing level, or level 0 when none passes. A tie
fails, so ties go to the finer level. A width that rounds to infinity passes
every level whose e_L × \|b\| is finite. Because the set of passing levels only
grows with the width, the level never decreases as the width grows, even for a
table that is not sorted.

The hardware multiplies the width by the reciprocal of \|b\| (good to about
2^-20 relative) instead of multiplying each error by b. Its answer must equal
the float64 evaluation of the rule above on every query whose decision margin
exceeds 2^-14 relative, where the margin of level L is
\|e_L × \|b\| − width\| / width, taken over every L < n.

Denormals are flushed to a zero of the same sign wherever the gate reads
them, in the query inputs and also in the budget and the level errors. A
denormal b is therefore the b = 0 case below, and a denormal e_L counts as a
zero. The registers keep the value as written, so ``GROUP_BUDGET`` reads back
unflushed. A level count above 16 is taken as 16.

The special cases below are taken in table order. The first query case that
applies decides the answer, and the level rows are used only when none does.
For example, a group with b = +infinity and e_1 = −1.0 answers level 0 at
every width, because the budget case comes before the level rows.

.. csv-table:: Query special cases, in priority order
   :header: "Case", "Answer"
   :widths: 50, 50

   "NaN in ``w``, ``gamma`` or ``t``", "level 0, status 2"
   "Infinity in ``w``, ``gamma`` or ``t``", "level 0, status 3"
   "width = 0, including a rounded width below 2^-126, which is flushed to zero", "level 0"
   "n = 0", "level 0"
   "b infinite or NaN", "level 0, whatever the level errors"

.. csv-table:: Level special cases, in priority order, for L < n
   :header: "Case", "Level L"
   :widths: 50, 50

   "e_L NaN or +infinity", "does not pass"
   "e_L = −infinity and b = 0", "does not pass (the product is NaN)"
   "b = 0", "passes"
   "e_L zero or negative", "passes"
   "any other e_L", "passes when e_L × \|b\| < width"

A query counts as kind 8 in ``STATUS`` and ``COUNT_8`` when its status is not
OK.

Group registers and the table
-----------------------------

.. csv-table::
   :header: "Offset", "Name", "Access", "Bits", "Reset", "Description"
   :widths: 8, 18, 8, 10, 8, 48

   "0x100", "GATE_ADDR", "RW", "11:8, 5:0", "0", "Table write pointer, with the group in bits 5:0 and the level in bits 11:8"
   "0x104", "GATE_DATA", "WO", "31:0", "", "Writes e_level of the pointed group and then adds one to the level (wrapping from 15 to 0 within the group). Unstrobed bytes are taken as zero."
   "0x200 + 4g", "GROUP_BUDGET[g]", "RW", "31:0", "0", "Budget b of group g, FP32"
   "0x300 + 4g", "GROUP_LEVELS[g]", "RW", "4:0", "0", "Level count n of group g"

The table is write-only, because its one read port serves the queries every
clock. Its contents are not reset, so software must write every level below a
group's count before using the group. A query accepted in the cycle after a
table, budget or level-count write completes sees the new value. A query
accepted earlier may see the old or the new value.

In a build without the gate, ``query_ready_o`` and ``query_rsp_valid_o`` stay
low and the registers above decode as unmapped.

Latency
=======

With the descriptor cached, the hit at the head of its warp and the texture
unit ready, the response handshake comes at most 40 cycles plus the read
latency after the hit is accepted. The read latency is counted from the
cycle after the hit is accepted to its RLAST handshake, so cycles in which
``ARREADY`` is held low count as read latency. For example, a hit whose read
takes 120 cycles returns at most 160 cycles after acceptance.

Every hit is answered within a bound that does not depend on how long other
hits keep arriving. With the texture unit ready, its response handshake comes
at most 525,824 cycles after the latest of these events:

* its acceptance,
* its RLAST handshake, if it sends a read,
* the R handshake of the descriptor read that it waits for, if any,
* the response handshake of the previous hit of its ordering domain.

Nearly all of the bound is the wait of hits that a fill released, or that
carry an error status, while other hits keep every dispatch slot busy (see
section Hit request). While ready is not held low for them, one of them is
dispatched after at most 4 slots of other hits and 2,048 held back, and once
it is held low they have all left within 128 more slots, so one of them leaves
at least once every 2 × (4 + 2,048 + 128) = 4,360 cycles. In the worst case
every one of the 128 tags is dispatched ahead of a hit in turn, which gives a
wait of at most 2 × (4 + 2,048 + 1) × 128 = 525,568 cycles as a ready head.
The bound adds 256 cycles for the phases before the hit is ready and after its
dispatch. A single such hit with no other ahead of it is therefore answered
within 4,616 cycles of the latest of the events above.
