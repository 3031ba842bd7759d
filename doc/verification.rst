======================
Krump-LOD verification
======================

We check the block at two levels. The hardest units have testbenches of their
own, with expected values from a model in the testbench. The whole block runs
under a top-level testbench whose expected values come from one
transaction-level reference model in float64 (``real``) arithmetic, written
from *Krump-LOD interface* without reading the RTL. Every run has the
RTL's assertions on, concurrent ones in the clocked modules and deferred
immediate ones in the two combinational pickers (``krl_lowest_set`` and
``krl_rr_pick``). The top-level tests and the unit testbenches of the
descriptor cache, gate, register block, reorder buffer and SFU start from
random flop values (``+verilator+rand+reset+2``), and the other unit
testbenches from zero.

Top-level testbench
===================

The testbench in ``dv/tb/`` drives the block as its neighbours would:

* a traversal model draws rays over three scenes (random triangles, a textured
  plane and a concave mirror mesh), with warps interleaved or with the 32
  lanes of one warp back to back,
* an AXI memory model serves both read ports with random latency (uniform over
  50 to 200 cycles by default) or, where a test sets it, a fixed number of
  cycles from the AR handshake to the RLAST handshake, with reordering across
  IDs, interleaved beats, random stalls and injected SLVERR and DECERR,
* a texture-unit model stalls the response port at random,
* an APB driver writes and reads the registers and keeps a shadow of them.

The scoreboard predicts every response with the reference model when the hit
is accepted, and checks every field when the response leaves. It keeps one
queue per warp, so per-warp order and exactly-once delivery are checked on
every response. Where a register write, an invalidate or a descriptor base
write completes while a hit is in flight, the hit may match the prediction
with the old or the new value. A cycle watchdog fails a run that stops making
progress, and checkers on both read ports fail an AR that changes or drops
before ``ARREADY``, a burst of the wrong length, size or attributes,
``RREADY`` low out of reset, more reads outstanding than the port allows and
a second descriptor read on an ID in use.

Each field is held to a bound around the model's value:

* the status must match,
* λ and λ_minor must be within 1/16 of a level (16 codes of s5.8) for status
  OK, and must match for other statuses. They must also match where every
  value within 1/16 of the model's gives one code after saturation and the
  clamp, which is the case more than 1/16 beyond ``LOD_MIN``, ``LOD_MAX`` or
  the s5.8 range, and at w_hit = 0, where both are min(``LOD_MIN``,
  ``LOD_MAX``),
* ``w_out`` must be within one FP32 ulp,
* ``γ_out`` must match, except where the curvature term applies. There it
  must be within 2^-16 (γ + 2 w_hit S) + 2^-126 of γ + 2κ w_hit, taking γ
  and w_hit as magnitudes and with S the curvature estimate whose numerator
  terms are replaced by the products of their vectors' lengths. Either sign
  of κ passes where \|(n̂0 + n̂1 + n̂2)·d\| ≤ 3·2^-16·\|d\|,
* the major axis must be the fixed (1, 0) where the model gives it (statuses
  other than OK, and d along the normal), and otherwise must have length 1
  within 2^-10. Its components must be within 2^-10 of the exact axis where
  the projection of d onto the triangle plane keeps at least 2^-10 of its
  length and a float64 evaluation of the interface's formula (B1 and B2, with
  d scaled so that its largest component lies in [1, 2)) comes within 2^-12
  of the exact axis. In builds without the anisotropic footprint it must be
  zero.

The model works on exact values wherever the interface rounds once. Every
FP32 input is an integer multiple of 2^-149, so the edges, the world and UV
cross products, c·c, c·d, d·d and the image of the major axis
(du1·B1 + du2·B2, dv1·B1 + dv2·B2) are formed as integers of up to 1,536 bits
and rounded only at the end, to float64 for the λ formula and to 24 bits for
the tests of zero area. An exactly zero cross product therefore comes out as
zero, and one whose partial products cancel at several levels keeps its
value. The exact axis is the exact image normalized in float64, good to about
2^-52. Where the float64 evaluation differs from it by more than 2^-12, only
the length is checked.

The float64 values behind a prediction (the bounds of ``γ_out``, the axis and
whether λ must match exactly) stay with the hit that was predicted and are
dropped once its response is checked.

The accuracy target, 1/64 of a level on 99.99% of hits, is checked by the
``accuracy`` and ``dir_scale`` tests, and for λ_minor also by
``aniso_random``. Below 10,000 checked hits the 99.99% rule allows no miss.

A query checker predicts each answer when its query is accepted, with the
testbench's gate model. That model follows the gate's registers through the
APB writes it sees and applies the level rule in float64. Each answer must
come at the gate's fixed latency with the query's ID and the expected status.
Its level must match the model where every level's decision margin exceeds
2^-14 relative and no write to the group completed while the query was in
flight, a query accepted in the cycle of the write counting as in flight.
Answers inside the margin are counted and not failed, and answers that
straddle a write are checked only by ``query_straddle``. In the minimal build,
which has no gate, each ``query_`` test instead presents a query for 400
cycles, which must not be accepted, and checks that the gate's registers
answer with PSLVERR.

At every release of reset the testbench checks the ports against the table
of *Krump-LOD interface*, section Clock and reset, and counts cycles from
cycle 0 as that table does. A hit presented in cycle 0 must be accepted in
cycle 2 and a query in cycle 1, and every reset test checks this for what it
presents in cycle 0.

The tests ``random``, ``plane``, ``mirror``, ``errors``, ``axi_stress``,
``error_backpressure`` and ``count_timing`` end with a counter check, in which
the status and error-counter registers must agree with the responses. While
they drain they also read every ``COUNT_k`` and ``STATUS`` every 200 to 600
cycles. A hit is counted before its response is valid, so each count must lie
between the responses of its kind taken before the read and those plus the
hits in flight that may be of that kind, and likewise for each status bit.

Every test ends by watching the hit response port for 500 cycles with no hit
in flight, and a response valid in that time fails it. Response valid is also
checked low in reset and in cycle 0 with the readies.

The directed tests ``degen_cancel``, ``cross_two_level``, ``axis_needle``,
``axis_weight_cancel``, ``axis_edge`` and ``range_extreme`` report their hits
that differ from the model in one error line, which names each such hit with
every field that fails its check. The details of each hit are printed on lines of their
own.

A test of ``dv/known_failures.list`` stays in the suite and is listed with the
pattern of the one error message its known issue explains. Its failure counts
as known only when the run ends normally and every error line of its log
matches that pattern. Any other error, an assertion or a time-out fails the
run as for any other test.

.. list-table:: Top-level tests (``dv/tests.list``)
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it drives and checks
   * - ``smoke``
     - 16 random-triangle hits of one warp, with no stalls.
   * - ``random``
     - 3,000 random-triangle hits with gaps between requests, texture-unit
       stalls in 30% of cycles and occasional stalls of 200 to 400 cycles.
   * - ``count_timing``
     - A NaN hit and then a fetch-error hit, each alone with the texture unit
       stalled. Once its response is valid, and while it is held, ``COUNT_0``
       or ``COUNT_3`` must already read one more than the responses taken,
       with its ``STATUS`` bit set. Then 600 random hits with record and fill
       errors and stalls, with the counters read as they go.
   * - ``plane``, ``mirror``
     - 2,000 hits on the textured plane and on the concave mirror mesh, with
       texture-unit stalls. Mirror rays start inside or outside the sphere,
       and half carry converging cones, some past their focus at the hit.
   * - ``warp_burst``
     - 2,048 hits with the 32 lanes of each warp back to back, and stalls.
   * - ``errors``
     - Random hits with SLVERR or DECERR on one or both record beats (15% of
       records) and on fills (8% of hits), eight groups of 12 hits merged on a
       failing fill with screened hits among them, and twice each the directed
       numeric cases: NaN, infinity and denormal on each input field, zero
       directions, bad UV records, thin and sliver triangles, grazing hits,
       zero areas in world and UV space, cones at and past their focus and λ
       saturation. Fetch, descriptor, NaN and infinity statuses must all occur.
   * - ``backpressure``
     - 3,000 hits with texture-unit stalls in half the cycles and stalls of
       1,500 to 3,000 cycles. All 128 tags must have been in use at once.
   * - ``quiet_burst``
     - Ten rounds in which the hit port idles for 200 to 1,500 cycles, the
       texture unit stalled for the first half, and then sends 148 to 228 hits
       back to back (warps interleaved, 32 lanes per warp, or one warp) while
       the texture unit stays stalled until every tag is taken. In alternate
       rounds the block drains first, and the first 128 accepts must then come
       every two clocks.
   * - ``axi_stress``
     - 2,500 hits with read latencies of 1 to 300 cycles, gaps between R beats
       and ``ARREADY`` low in 40% of cycles each, fetch errors on 5% of
       records, failing fills on 3% of hits, 1,024 textures so that the cache
       misses and evicts, and texture-unit stalls.
   * - ``error_backpressure``
     - 2,400 hits with SLVERR or DECERR on 30% of records and failing fills on
       20% of hits, and eight groups of ten hits merged on a failing fill,
       every third with a failing record too. Read latencies are 20 to 250
       cycles, with ``ARREADY`` low and R gaps in 20% of cycles, the texture
       unit stalls in 60% of cycles and sometimes for 600 to 1,200, and the
       second half of the hits spreads over 1,024 textures. All 128 tags must
       have been in use, and both error statuses held by a stall.
   * - ``accuracy``
     - 100,000 random-triangle hits over the specification's input range,
       with aspect ratios up to 2^24, grazing hits near n·d = 2^-10 and cones
       past their focus, with no stalls. Of the hits with status OK inside the
       range and the unclamped λ inside the clamps, at least 99.99% must be
       within 1/64 of the float64 λ and all within 1/16, and every miss is
       printed. In the anisotropic build λ_minor is held to the same targets.
   * - ``dir_scale``
     - 200 hits (three random triangles to one mirror hit) and three directed
       ones, each sent with d multiplied by 2^k for up to 22 values of k, 0
       among them. These take the largest component to both ends of the FP32 normal
       range, carry \|d\| below 2^-63 and to 2^64 and above, and push each
       smaller component just under the normal range, where screening flushes
       it. Every copy must return the same status, λ, λ_minor, axis,
       ``w_out`` and ``γ_out`` as a hit whose d is the copy's as the block
       scales it (largest component in [1, 2), and zero for a flushed
       component or one more than 126 binades below the largest). Only
       ``γ_out`` may differ, inside the side-test band. The directed hits are
       d = (2^-120, 0, 0) straight onto a right triangle with unit legs and
       unit UV legs (w = t = 1, γ = 0, a 1 × 1 texture, λ = 0), and d with
       components 126 and 127 binades below the largest, on a generic
       triangle and on one whose normal is across the largest component.
       λ is held to the accuracy targets.
   * - ``monotonic``
     - 150 groups of 12 hits, each with one triangle and record and a growing
       ``|w|``, in shuffled order. Within a group λ must never fall as
       ``|w_hit|`` grows. Every group keeps w and γ·t of one sign, so no cone
       here is past its focus.
   * - ``registers``
     - Reset values, read-only and write-only registers, full writes and byte
       strobes, and unmapped and misaligned addresses, which must answer
       PSLVERR and change nothing. Then hits under new bias, clamps and n·d
       clamp, writes of them under traffic, the sticky status bits and
       counters with their clear, a descriptor base write under traffic,
       invalidates of one texture and of all after a descriptor change, and
       invalidates while merged misses wait on a 400-cycle fill.
   * - ``desc_races``
     - A second lookup of a missing texture 0 to 98 cycles after the first, in
       steps of two, against a 60-cycle fill that fails for every third
       offset, then runs of six back-to-back misses to one texture with a
       screened hit among them, and 80 textures cycling through the 64 entries.
   * - ``invalidate_merged``
     - 48 rounds in which 4 to 10 hits of a new texture, one of them
       screened, wait merged on a fill of exactly 160 cycles (attribute reads
       take 10 to 40) while the texture's descriptor is changed and the
       texture, or every entry, is invalidated. The write completes at one of
       twelve offsets from the edge that takes the fill's beat (120, 40, 8, 3,
       2 and 1 before, the same edge, and 1, 2, 3, 8 and 40 after). Hits
       accepted before it completes may see either descriptor, and the next
       hits, the first in the cycle after the write, must see the new one and
       read it again. An invalidate of every entry also changes a second
       waiting texture and the frequently used ones. Half the rounds add a
       second invalidate while the new fill is out, and the first fill fails
       in about a third of the rounds and the later fills in another third.
       Invalidates must have landed one edge before, at and one edge after a
       fill's return, and a quarter of the rounds must have had a hit
       accepted in the cycle after the invalidate.
   * - ``reset``
     - Four resets, each with a response stalled and reads outstanding on both
       ports, then a hit and an APB access in cycle 0. An access whose setup
       phase falls in cycle 0 (a read of ``ID``, a read and a write of
       ``LOD_BIAS``) must complete with no wait state and the right value, and
       one whose access phase falls in it must see one wait state.
   * - ``reset_fill``
     - Six resets, each while at least four hits wait merged on an 800-cycle
       fill. The descriptors change during reset, so hits of the same texture
       from cycle 0 on must fetch again and see the new contents.
   * - ``reset_apb``
     - Reset in the setup and in the access phase of a write to each writable
       register, ``INVALIDATE``, ``STATUS``, a counter and, with the gate,
       ``GATE_ADDR``, ``GATE_DATA``, a budget and a level count, with hits in
       flight and the registers away from reset values. A hit and a read of
       the same register come in cycle 0, and the read must complete with no
       wait state and the reset value. Every register must then read its
       reset value.
   * - ``reset_tag_reuse``
     - A secondary hit with a 2-cycle read and a 2-cycle descriptor fill is
       cut by a reset of 1 to 3 cycles, 1 to 72 cycles after its accept, and
       a hit on the same texture follows in the first cycle after reset. It
       must take the same tag (checked by its ARID) and return the model's
       values.
   * - ``reset_points``
     - 24 resets, three at each of eight traffic points (beat 0 of an
       attribute burst taken and beat 1 not, a descriptor beat valid and not
       taken, just after a descriptor beat is taken, every tag in use with
       the response port stalled, a hit valid and ready before its accepting
       edge, ``ARVALID`` waiting with reads outstanding on both ports, just
       after a response is taken, and a hit held off with tags free while the
       entries wait on 400-cycle fills of more textures than there are
       entries), under fetch and fill errors and, with the gate, queries at
       one per clock. Reset spans one to five rising edges while the
       frequently used descriptors are rewritten, and in alternate rounds the
       texture unit's ready and both ``ARREADY`` stay high through reset and
       cycle 0, so that anything left over would be taken. A hit, a query and
       an APB access (a read of ``ID`` or ``LOD_BIAS``, or a write of
       ``LOD_BIAS``) come in cycle 0. After a bias write the hit must use the
       new bias, the query must be answered once, and the access must
       complete with no wait state.
   * - ``desc_base_change``
     - The 48-bit descriptor base changed ten times by two writes, in either
       order, under traffic. Hits accepted after the second write must see the
       new table, and hits between the writes, of which there must be at
       least one, the intermediate or the new one.
   * - ``latency``
     - 300 descriptor hits one at a time, after a warm-up that fetches each
       texture. A response must leave within the read latency plus 40 cycles
       of the accept. The read latency is counted from the cycle after the
       accept to the RLAST handshake, so cycles with ``ARREADY`` low count as
       read latency. Only hits that the limit covers are measured (descriptor
       filled before the accept, no older hit of the warp unanswered, texture
       unit ready until the response, as the ports show them). The others
       are counted by reason, and at least half must be measured. A hit
       accepted with at most 8 unanswered must take the next AXI ID in turn,
       which checks the tag allocation order.
   * - ``latency_warps``
     - The same limit with 4, 12 and 32 warps, 600 hits each, every warp
       holding one descriptor hit at a time, so that each hit is its warp's
       head while others compete for dispatch. Every hit must be measured and
       hit in the cache, and the tag order is checked as in ``latency``.
   * - ``latency_short``
     - One hit at a time on a cached texture, four at each fixed read latency
       of 2 to 8, 16, 24, 28, 32 and 64 cycles from AR to RLAST, with
       ``ARREADY`` and the texture unit always ready. Each must meet the
       limit of ``latency``. A two-beat read takes at least 2 cycles, so 2 is
       the shortest read.
   * - ``latency_fill``
     - Attribute reads of exactly 61 cycles and descriptor fills of exactly
       200. Warps 0 to 30 each send one hit on a texture that is not cached,
       so that its fill releases 31 warp heads at once, and warp 31 sends a
       hit on a cached texture 21 cycles before the fill returns. The round is
       repeated with warp 31's hit from 60 cycles before the return to 70
       after it in steps of 5, and with 28 warps released and the other four
       sending cached hits 6 cycles apart, from 40 cycles before the return to
       40 after in steps of 10. Every cached hit is its warp's head and must
       meet the limit of ``latency``.
   * - ``latency_contend``
     - A hit with a read of 2 or 3 cycles from an idle warp, 60 cycles after
       two older heads on warps 1 and 2 whose long reads are placed beat by
       beat to end 1 to 40 cycles after its own, with both accept orders so
       that either older hit can hold the lower tag. All three hits must meet
       the limit of ``latency``, and the beats must land where they were
       placed.
   * - ``latency_stream``
     - Three cases, four rounds each. In A a cached hit H with a 60-cycle
       read is followed by 300 screened hits (w = NaN) from warps 1 to 31,
       one every even cycle, and in A2 by 600 cycles of cached hits with
       2-cycle reads from warps 1 to 31 in turn. In B warps 0 to 7 wait on
       one descriptor fill of 100 to 220 cycles while cached hits with
       2-cycle reads stream from warps 8 to 31. Every hit at its warp's head
       with its descriptor cached must meet the limit of ``latency``, no
       screened hit may send a read, and every released head must be
       answered before the stream ends.
   * - ``fill_stream``
     - Four rounds, each from reset. One hit on each of textures 0 to 3
       fills the cache, warps 24 to 31 then send one hit each on the uncached
       texture 200 in cycles 0 to 14, and from cycle 40 a cached hit of warps
       0 to 23 in turn is offered every even cycle for 6,000 or 12,000
       cycles. Records end 61 cycles after their AR (2 in two of the rounds)
       and the fill 100 cycles after its AR, with every ready high. Every hit
       must be answered and match the model, and every stream hit that the
       latency limit covers must meet it. Each released head must be
       answered within ``FillWaitLimit`` (525,824 cycles) of its acceptance,
       the bound that *Krump-LOD interface* (section Latency) gives every
       hit. Acceptance is the earliest of the events that the interface
       counts from, so the test counts at least as many cycles as the
       interface. The worst wait of the released heads may also grow by at
       most 32 cycles from the shorter stream to the longer, so a head that waits for as long as the stream
       lasts fails even where its wait stays under the bound.
   * - ``throughput``, ``throughput_burst``
     - 6,000 hits with 91% descriptor hits and read latency of 50 to 200
       cycles, from a memory that returns a beat every cycle it has one due,
       with warps interleaved and with the 32 lanes of one warp back to back.
       The rate between the 20% and 80% points of the accepts must reach 0.5
       hits per clock. At most 10% of hits may read a descriptor, and queries
       run only where a line asks for them. Each run prints the even cycles
       without an accept by cause, the mean tag occupancy, the mean and worst
       tag life by stage and the read latency (section Throughput).
       ``throughput_burst`` is a known failure and runs on 29 seeds. Its
       lines in ``dv/tests.list`` also send the bursts of warps 0 to 31 in
       turn rather than at random (``+burst_in_turn=1``), draw 96% of hits
       from cached textures (``+desc_hit_percent=96``), make the memory
       finish each read before it returns data of another
       (``+interleave=0``) or add one query per clock on 64 random groups in
       a build with the gate (``+queries=1``). A burst rate below the lower
       figure of the known issue for the build fails with an error that the
       known-failure pattern does not match, and the pattern matches no rate
       below the lower figure of either build.
   * - ``throughput_collide``
     - ``throughput_burst`` with fixed read latencies in place of random
       ones. Lane j of every even burst reads in 200 − 2j cycles from AR to
       RLAST and lane j of every odd burst in 136 − 2j, so the 64 reads of a
       pair of bursts fall due in one cycle. It is a known failure, with a
       floor per build as for ``throughput_burst``.
   * - ``throughput_fills``
     - One hit on each of textures 0 to 15 (64 × 64 descriptors) fills the
       cache, and then 12,000 hits are offered with ``hit_req_valid_i`` high
       in every cycle, hit i from warp i mod 32, with reads of 50 to 200
       cycles, every ready high and, in a build with the gate, one query per
       clock beside them. In each block of 340 hits the first 31 (31 warps in
       a row) look up one texture not seen before, so that one fill releases
       all 31 heads together, and the rest look up textures 0 to 15 at
       random. Its other lines use blocks of 170 with 16 sharing and of 96
       with 9. The rate is the accepts over the cycles from 1,000 after the
       first offer to the accept of the 64th hit from the end, and it must
       reach 0.499. The slots without an accept are counted by cause as in
       the other throughput tests, and none in the window may find a tag free
       and the descriptor cache ready, because such traffic must not hold the
       port low for the hits that a fill released. Every hit must match the
       model and be answered within ``FillWaitLimit`` of its acceptance, and
       every hit that the latency limit covers must meet it.
   * - ``degen_cancel``
     - Ten hits whose world cross product is exactly zero while its products
       span far more than 2^50: p1 = p2 with p0 2^50 to 2^80 away in
       magnitude, either way round and with mixed magnitudes across the axes,
       p0 = p1, and e2 equal to 8, 16, 2^20 and -4 times e1. The model must
       give ``KrlStWorldDegen`` for each, and the block must return it with λ
       and λ_minor at ``LOD_MAX`` and the axis (1, 0).
   * - ``cross_two_level``
     - 54 hits whose partial products cancel at two levels. With
       p0 = (−H, −H, 0), p1 = (3m, 2m, 0) and p2 = (2m, m, 0) for nine pairs
       (H, m) from (2^127, 1) to (2^100, 2^-30), c is (0, 0, −m²). The same
       triangles are sent in the plane x = 0 and with every coordinate's sign
       flipped, and the pattern is also put in the UV values, where
       A_uv = −m². The other space has legs of m, so λ stays inside the
       clamps. The model must give c or A_uv exactly and status OK, and every
       field is checked against it. The first hit (H = 2^127, m = 1) is also
       written out as words, and the built one must equal them.
   * - ``axis_needle``
     - A needle UV map with u0 about -5.3·10^7, the other coordinates near
       10^-4 and \|d projected\| = 0.0059·\|d\|, and six needle maps drawn
       from the seed, three with a large u0 and three with a large v0 (2^24 to
       2^28 times the other coordinates), with d projected nearly along
       p2 - p1. A drawn map is kept when the model checks its axis by
       component and rounding B1 and B2 to FP32 would move a component by more
       than 2^-6. Every field is checked against the model, and without the
       anisotropic footprint the axis must be zero.
   * - ``axis_weight_cancel``
     - A hit whose axis weights nearly cancel (B1 + B2 is 2^-52.5·B1) while
       v0 = 9.2·10^21 carries that sum into the image, and eleven variants
       that keep the structure: the triangle and d mirrored in each axis, the
       axes turned, every position and d negated, d reversed, u or v mirrored,
       u and v swapped, vertices 1 and 2 swapped with their UVs, and one
       combination. The model must give the first hit the axis
       (0.000158, 1.0) and hold every axis by component. Every field is
       checked against the model, and without the anisotropic footprint the
       axis must be zero.
   * - ``axis_edge``
     - A hit whose d projected runs along p2 − p0 to about 2^-43 of the
       terms of the weight of vertex 1, with u1 and v1 (1,921 and 7,963) far
       from the other two vertices, which differ by a small step at right
       angles. The model must give it the axis (0.651044, −0.759040) and hold
       it by component. Then 32 drawn hits for each band of cancellation from
       2^-36 to 2^-44: a well-shaped triangle of size about 1, an FP32 d
       stepped an ulp at a time until the weight of the vertex opposite the
       edge falls in the band, that vertex's UVs 2^10.5 to 2^13 from the
       others, and a step between the other two that makes both terms of the
       image about the same size. The cancelling vertex takes each index in
       turn. Every field is checked against the model, which holds the axis
       by component wherever the interface does. At least half of the drawn
       hits must be held that way, and the run prints per band how many were
       held and how many differ. Without the anisotropic footprint the axis
       must be zero.
   * - ``range_extreme``
     - Twelve hits whose intermediates leave the FP32 range: a component of
       c beyond it, once with the products of the edges' high parts
       cancelling in every component and once without, 2·w_hit/D below it
       (world scale about 2^50) and above it (world scale about 2^-30), c·c
       beyond it with ``secondary`` clear, coordinates from 2^-110 to 2^80 in
       one triangle, w_hit beyond it, an edge low part below 2^-126, a sliver
       at 2^60, ``γ_out`` that overflows and one that flushes, and w + γ·t =
       2^-138 (``w_hit_flush``), where w_hit flushes to zero and ``γ_out``
       must equal γ bit for bit. Every field is checked against the model.
       The model's ``γ_out`` of the second and third hits (1.539·10^-28 and
       -1.761·10^32), its axis of two hits ((0.9586, -0.2848) and (0.1026,
       0.9947)) and its outputs of the later hits are checked first against
       the values the cases were written with.
   * - ``range_random``
     - 20,000 hits whose FP32 fields take a biased exponent uniform over 0 to
       254 (0 gives a zero or a denormal), vertices drawn independently and
       one hit in 16 kept below 2^-36 so that both statuses occur. Every
       field is checked against the model. The test fails unless the model
       reports at least 200 hits for each kind of intermediate beyond the
       FP32 range that the build computes, 200 of each status and 200 whose
       c or A_uv cancels deeply. Such a sum, formed from the high and low
       parts of its differences, ends within 24 bits of the place 96 bits
       below its largest product, and some of its products have bits below
       that place, so a sum that kept only the top 96 bits would lose it.
   * - ``cone_mirror``
     - 1,600 hits on the mirror mesh with stalls, half of them single and the
       rest along rays traced through up to four reflections, each hit
       carrying the model's outgoing cone of the one before, then four sphere
       cases (convex, concave at and past its focus, all vertices at one
       point). Chained rays must hit both sides of the mirror and a cone must
       come back past its focus, and with the curvature term at least 800
       ``γ_out`` values must be checked against the curvature bound.
   * - ``cone_flat``
     - 1,600 secondary hits, alternating between the textured plane and flat
       mirrors far from the origin whose vertex normals share one code, with
       two directed far mirrors every 64 hits. ``γ_out`` must equal γ bit for
       bit, and with the curvature term at least 1,200 such checks and no
       bounded one must be made.
   * - ``aniso_random``
     - 20,000 random-triangle hits with stalls, and after each 1,000 the 14
       directed footprint cases (λ_minor at a small ratio and just inside,
       just beyond and far beyond the 16:1 limit, saturation at both ends,
       grazing hits at and below the n·d clamp, a ray in the triangle plane,
       straight-on and diagonal axes, collinear UV and world triangles, and a
       cone at its focus). In the anisotropic build λ_minor is held to the
       accuracy targets and at least 10,000 axes are checked by component. In
       other builds λ_minor must equal λ.
   * - ``query_registers``
     - Reset values of ``GATE_ADDR``, ``GATE_DATA`` and the 64 budgets and
       level counts, pointer reads and writes with byte strobes, data writes
       that step the level and wrap within the group, budgets and counts with
       each strobe pattern, and unmapped and misaligned addresses, all read
       back against the gate model. A data write with some strobes low must
       store zero in the other bytes, as queries then show. Every group is
       then programmed at random and takes 2,000 queries.
   * - ``query_random``
     - Four rounds, each programming all 64 groups at random and sending 6,000
       queries at one per clock with 3% idle cycles, beside 2,000 hits. Tables
       are sorted or not, with negative and zero errors, budgets include
       zeros, negative values and powers of two, and level counts include 0
       and 17 to 31. Most widths lie near a threshold, and 1% of queries carry
       a NaN or infinite w. A query that reads an unwritten row fails the run.
   * - ``query_monotonic``
     - Three rounds of 16 random groups, each taking 150 random widths and
       widths 2^-22 relative on either side of every threshold, shuffled.
       Among answers with status OK, a wider query must never get a lower
       level and equal widths one level, inside the margin as well.
   * - ``query_special``
     - Hand-worked cases on 24 groups, each checked against its hand answer for
       both the gate model and the block: NaN, infinite and denormal inputs,
       zero widths, zero, infinite, NaN, negative and denormal budgets, NaN,
       infinite, negative, denormal and signed zero errors, level counts of 0,
       5, 16, 17 and 31, and a width that overflows FP32. The block's answers
       to four exact ties are printed and not failed, because a tie lies
       inside the 2^-14 margin (the ``lod_gate`` unit test does fail a tie
       that goes to the coarser level). 300 random queries then wrap the ID.
   * - ``query_writes``
     - 40 rounds of 800 queries, 90% to one of eight groups, with six writes to
       that group among them, 5 to 40 cycles apart: a budget, its top byte
       alone, a level count, its low byte alone, one table entry or a whole
       row. Queries accepted after a write completes are checked against the
       new values, and those in the cycle right after a write must number at
       least half the writes. Queries in flight at a write are not checked.
   * - ``query_straddle``
     - 300 rounds of queries at one per clock, mostly to one group, while two
       or three of its registers are rewritten (mostly the budget and the
       level count, otherwise a table entry with one or both), back to back
       or a few cycles apart. A query accepted up to the cycle in which a
       write completes may see the old or new value of each register on its
       own, so its level must equal the gate model's for one mix of old and
       new values. Answers that only a mix inside the margin explains are
       counted, not failed, and queries after the last write must give the
       level of the new values. The widths make the mixes give different
       levels where they can. At most 30 rounds may lack a query checked
       after their writes, at least 2,400 straddling queries must be checked,
       and at least 75 must straddle both a budget and a count write and be
       explained by one mix alone.
   * - ``query_apb_stream``
     - 30 rounds of 500 queries at one per clock, 90% to one group, beside
       1,500 hits. In each round a run of APB writes, each starting in the
       cycle after the one before completes, takes 12 random steps: that
       group's budget or level count, a pointer write and up to 16 of its
       table entries, another group's budget, ``LOD_BIAS`` or ``ND_CLAMP``.
       Queries and hits accepted after a write completes must use the new
       values, and at least 10 queries must be checked in the cycle after a
       write.
   * - ``query_reset``
     - Four resets, each with queries in flight, a response stalled and
       attribute reads outstanding. No answer may appear for the dropped
       queries. A query, a hit and an APB access then come in cycle 0, and
       the query must be answered once. An access whose setup phase falls in
       cycle 0 (reads of ``GATE_ADDR`` and of a budget, which must be zero,
       and a write of a level count) must complete with no wait state, and one
       whose access phase falls in it with one. The tables are then rewritten
       under traffic.
   * - ``cover``
     - Directed stimulus for cover points the other tests miss: infinities of
       both signs and zeros on every hit field, with the gate every FP32 class
       on every query field, octahedral codes of -32768, extents whose product
       rounds up a binade, descriptor base writes while lookups allocate, more
       missing textures than entries, and attribute reads on all 128 tags.

Throughput
----------

The throughput tests offer a hit in every even cycle and keep the texture
unit ready, so the rate is set by the block and the memory alone. Each run
prints its rate between the 20% and 80% points of the accepts, the even
cycles without an accept by cause, the mean tag occupancy, the mean and worst
tag life by stage, and the read latency, counted as *Krump-LOD interface*
(section Latency) counts it, from the cycle after acceptance to the RLAST
handshake. It also prints 126 over its worst tag life. At least 126 tags are
in use at a refused accept (see below), each accepted within the worst tag
life before it, so this is a rate that the run's own waits guarantee. In
every run of the table each even cycle without an accept found no free tag,
and at most 10% of the hits read a descriptor.

.. list-table:: Burst throughput (``make test``, seeds of ``dv/tests.list``)
   :header-rows: 1
   :widths: 22 10 7 17 13 13 18

   * - Test
     - Build
     - Runs
     - Hits per clock
     - Mean read latency
     - Worst read latency
     - 126 / worst tag life
   * - ``throughput_burst``
     - default
     - 29
     - 0.4791 to 0.4949
     - 157 to 163
     - 241 to 330
     - 0.346 to 0.444
   * - ``throughput_burst``
     - minimal
     - 29
     - 0.4845 to 0.4974
     - 158 to 166
     - 243 to 312
     - 0.361 to 0.460
   * - ``throughput_collide``
     - default
     - 1
     - 0.4338
     - 195
     - 295
     - 0.370
   * - ``throughput_collide``
     - minimal
     - 1
     - 0.4511
     - 196
     - 292
     - 0.380

The 29 seeds of ``throughput_burst`` are 1, 9, 15, 88, 96 and 101 to 127
without 112, 115 and 116. Those three drew misses on more than 10% of their
lookups, which the test fails as outside the target's conditions.

The memory draws every read's latency from 50 to 200 cycles, but the reads
do not end within 200 cycles at the port. At one hit every two clocks the
attribute R channel carries a beat in every cycle, and reads of one ID return
in order, so a read that falls due behind others waits for them. The reads of
``throughput_burst`` therefore take 157 to 166 cycles on average, where the
draw alone gives 126, and the worst read of each run ends 241 to 330 cycles
after the cycle after acceptance. ``throughput_collide`` builds on this. The
64 reads of each pair of bursts fall due together and leave over 128 cycles,
and the rate drops to 0.434 in the default build and 0.451 in the minimal
build.

The runs say nothing about traffic that the tests do not draw, so we also
derive a rate that holds for any arrangement of lanes and warps. It rests on
these assumptions:

* a hit is offered in every even cycle and the texture unit is always ready,
* an even cycle without an accept finds no free tag, so descriptor lookups
  never hold the port (the slot counts above check this in every run),
* every attribute read ends at least 50 and at most 200 cycles after the
  cycle after acceptance, and every descriptor fill within 200,
* the dispatcher picks a tag in every pick cycle in which a tag is ready, by
  the last rule of the pick (*Krump-LOD design*, section Intake and
  dispatch),
* the reorder buffer retires a hit in every cycle in which the oldest hit of
  some warp has its result, as one list can retire every clock.

Beyond these, nothing is assumed about the order of lanes and warps, the
dispatch classes or which lookups miss or merge.

Take an even cycle e in which a hit is refused. A freed tag is offered within
two cycles (section Formal proofs), so at least 126 tags are in use at e. We
look back over the T = R + w + P + W cycles before e, with the terms of the
table below. If every tag in use at e was accepted in that window, the window
holds at least 126 accepts. Otherwise some tag x accepted before the window
is still held at e. Then x and every older hit of its warp were ready by
e − T + R. Had each of them been dispatched by e − P − W, their results would
all be written by e − W, and x would have returned its tag by e. So one of
them stayed ready without a pick for the w cycles in between, and the
dispatcher took another tag in each of their picks, at least w/2 − 1 of them.
At most 127 of those tags were ready when the wait began. Each of the others
became ready during it, which puts its acceptance inside the window. With
w = 508 the window again holds at least 253 − 127 = 126 accepts. Every window
of T cycles that ends in a refused cycle therefore holds 126 accepts, and
stepping back from any cycle window by window, with one accept every two
cycles between windows, gives a rate of at least 126 / T.

W comes from a count of the same kind. Once x and every older hit of its warp
have their results, a hit retires in every cycle until x does. Each of those
is one of the at most 127 other hits in use at that point or a hit accepted
later. A later hit has its result no sooner than 53 + P cycles after its
acceptance, and hits are accepted at most one every two clocks, so x retires
within 201 − P cycles and returns its tag in the cycle after.

.. list-table:: Terms of the throughput bound
   :header-rows: 1
   :widths: 24 12 12 52

   * - Term
     - Default build
     - Minimal build
     - From
   * - R, acceptance to ready
     - 203
     - 203
     - A read or fill that ends 200 cycles after the cycle after acceptance,
       the record reported done in the cycle after RLAST (*Krump-LOD design*,
       section Attribute fetch), and one more cycle for the wake-up of the
       tags that wait on a fill
   * - w, ready without a pick
     - 508
     - 508
     - 2 × (126 + 127 + 1)
   * - P, dispatch to result
     - 29
     - 21
     - One cycle to the attribute phase, its 25 or 17 cycles and three of
       cone update (*Krump-LOD design*). Every run above measured exactly
       this.
   * - W, result to tag return
     - 173
     - 181
     - 202 − P, from the count above
   * - T
     - 913
     - 913
     - R + w + P + W
   * - Rate of at least 126 / T
     - 0.138
     - 0.138
     -

The bound is far below the measured rates because the count lets every other
tag go first, in the dispatcher and in the reorder buffer. The specification
gives no tighter wait for a ready tag that is not its warp's head, and the
wait bound of a fill-class head (525,568 cycles) is far looser than this count,
so we use neither. The count also takes the hit port to be ready whenever a
tag is free. It therefore leaves out the accept slots that the dispatcher has
the intake skip, and the cycles in which it has the port closed, while a
fill-class head is held back and fewer than 64 tags are in use. The bound needs reads that end within 200
cycles, which the testbench memory does not keep to, so its runs do not test
it. With the worst read of the runs (330 cycles, so R = 333) the same count
gives 126 / 1043 = 0.121, and every run stays well above that and above 126
over its own worst tag life.

Unit testbenches
================

.. list-table:: Unit testbenches (``dv/unit/``)
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it drives and checks
   * - ``intake``
     - Screening and the flushed operands, tag allocation and free, the ready
       rule (even cycles only, with a free tag and the lookup ready, low in the
       first cycle after reset, in each accept slot that the model's given-up
       fill shares skip and while the model's port is closed, which must not
       last over 256 cycles, with the model counting the tags in use), the attribute request, warp append,
       position-phase outputs, and every cycle's dispatch against a model of
       the pick rule with its two classes of warp heads, the keys, the hold,
       the fill share, the given-up count, the closed port and the rotating
       pointers. Position results, records and descriptors arrive in varied
       orders over seventeen settings, each started by a reset, most under
       traffic. A tag that becomes ready alone must be dispatched within
       three cycles. In the ninth setting one fill releases
       the heads of warps 0 to 30 together, and the RLAST of warp 31's hit,
       whose descriptor hit, comes six cycles later. That head must leave
       within three cycles of its record, with at least 27 released heads
       still waiting. Settings ten to fourteen send a hit every even cycle and
       give the fetch one record every two cycles. In the first two, warp 0
       sends a hit with a cached descriptor and a 60-cycle read, and warps 1
       to 31 follow. In the first the stream hits fail screening, and warp 0's
       hit must leave within five cycles of its record. In the second they are
       cached hits with 2-cycle reads, every sixth waiting for a fill. A hit
       whose record came last must be picked in time to meet the latency
       limit, and any other prompt head within S slots of its key. In the
       third the heads of warps 0 to 7 wait for a fill while warps 8 to 31
       stream hits whose position reports come S slots late. In the fourth
       the heads of warps 0 to 7 wait for a fill of 100 cycles while warps 8
       to 31 send 2,600 cached hits with 60-cycle reads. An accept slot must
       be skipped, every released head must leave within
       2 × 8 × (``FillShare`` + ``PaceAfter`` + 30 + 4) = 736 cycles of its
       fill, which allows each head its share, the picks given up before the
       skipped slot, 30 more while that slot comes back and four for the
       queue, and every prompt pick must stay within its slack. The fifth
       repeats the fourth with the records bunched, one every two cycles from
       the first one on whatever the accepts skip, so no skipped slot comes
       back. A slot must be skipped and the port must close, every released
       head must leave within 2 × (``FillShare`` + ``GiveUpFew`` + 128) + 4 =
       396 cycles of its fill, and every prompt pick must again stay within
       its slack. The last three settings offer 12,000 hits, one every even
       cycle, from warps 0 to 31 in turn, with reads of 50 to 200 cycles
       returned in order per read ID. In every block of 340, 170 or 96 hits
       the first 31, 16 or 9 share one fill, and the others hit in the cache.
       No accept slot may be skipped or closed while a hit is offered, and the
       rate from cycle 1,000 on must be at least 0.499 hits per clock. The
       run prints, for each setting, the tags in use whenever a given-up share
       could skip a slot.
       The run must show held report heads and fill picks given up. The waits
       of warp heads and other tags are printed, not checked.
   * - ``attr_fetch``
     - The AXI master against a slave with random latency, reordering across
       IDs, interleaved beats, ``ARREADY`` stalls and long blocks, and SLVERR
       and DECERR on either beat. It checks the ID (tag modulo 16), address,
       order and attributes of each AR, ``RREADY``, one done per read in the
       cycle after RLAST with the error of either beat, and the record read
       back, with resets under traffic and a request in the first cycle after
       each, and again with the record buffer in flops. A second testbench
       checks the RAM wrapper in eight shapes, in macro and flop form, and the
       FIFO against a queue.
   * - ``desc_cache``
     - Every race of the design review's first finding, fill errors with merged
       waiters, invalidates against merged misses and in the cycle of a lookup
       or around a fill, base writes at six offsets from an allocation, random
       traffic over 8, 90 and 400 textures, and a reset under traffic. A
       descriptor read must come from a good fill of the tag's texture that its
       lookup may see, and an error status only from a failed fill.
   * - ``geom``
     - The xf operators against float64 rounded to xf. The exact difference
       and the multiply (at three and at six cycles) must match bit for bit.
       The sums of products must equal the double-double sum of their
       products rounded to xf, or lie within 1 ulp of it where the products
       spread too far apart for a double-double to hold their sum. Both
       phases run on random, thin and grazing triangles at their fixed
       latencies, with the cross product within 1 ulp, the dot products
       within 1/2 ulp of the rounded cross product, the log2 terms within a
       bound, the position report and the base write at their cycles, and a
       reset under traffic. The thin triangle (2^-100, 2^-46, 0),
       (2^45, 2^45, 0), (2^46, 2^46, 0) comes in one hit of 200 and one UV
       record of 50, and its c_z must be the nearest xf of the double-double
       value.

       A second testbench runs the curvature term and the major axis through
       both phases and the cone update with the real SFU lanes, in all four
       combinations of the two switches. It keeps the cone tables itself,
       dispatches each hit at the first cycle its position report allows or
       up to 32 cycles later, presents each group only in the cycle after its
       read, and fails a read of a row that the hit has not yet written.
       q1, q2 and the direction must match a double-double value bit for bit,
       and F must be within 2^-16 of it. Each of the three vertex weights
       (d × g_k)·c, with g_k the edge opposite vertex k, must be within
       2^-47·\|w_k\| + 2^-69·Σ_i \|(d × g_k)_i·c_i\| of its exact value
       w_k, formed on integers of 1,280 bits, as the sum of its three parts,
       and weights that are all zero must come out as zeros.
       Directed hits whose intermediates leave the FP32 range (2·w_hit/D near
       2^-143 and 2^142, c·c near 2^172, coordinates from 2^-110 to 2^80,
       w_hit = 2^200, an edge low part of 2^-149 and a curvature term that
       overflows or flushes) are checked for status, λ, ``w_out``, ``γ_out``
       and axis. ``γ_out`` must meet the top-level bound, and κ must have the
       right sign on spheres hit from outside and inside. The axis must be
       within 2^-10 of a double-double evaluation wherever float64 comes
       within 2^-12 of it, on slivers, ordinary triangles, needle UV maps (one
       coordinate 2^16 to 2^30 times the others) and far-vertex triangles. In
       these one vertex lies 2^20 to 2^60 times farther from the other two
       than they are apart, so the weights of the near vertices nearly
       cancel. Half of their UV maps are affine in the positions. The others
       have UV values up to 1 and, for a distance ratio of 2^f, a coordinate
       of 2^(f + 8) to 2^(f + 24) at the far vertex, which carries the
       cancelled sum into the image. The far-vertex example of *Krump-LOD
       design* (section Curvature and the major axis) is also sent as a
       directed hit. Its double-double axis is checked first against
       (0.000158, 1.0), and the hit fails unless it has status OK, a
       projection of at least 2^-10·\|d\| and a float64 evaluation within
       2^-12, so that its axis is always checked. Edge-direction triangles
       have d projected along one edge, so that the weight of the opposite
       vertex is 2^-36 to 2^-44 of its terms. They are built on integers, with
       q0 and d below 2^23 and q2 a multiple of 4 below 2^25, so that s and c
       need more than 48 bits, and the third vertex from a convergent of the
       ratio of two components of d·\|e2\|² − e2·(d·e2). The far vertex has
       UV values of about 2^9 to 2^14, and the other two differ by a step that
       makes both terms of the image comparable. The testbench reports the
       checked and failed hits by the cancellation of the weight. The triangle
       of *Krump-LOD design* (section Accuracy of the major axis) is sent as
       a directed hit, checked first against (0.651044, −0.759040) and held to
       the same conditions as the far-vertex example. Apart from the directed
       range hits, λ is not checked there, and λ_minor only against λ (at
       most 4 levels below it).

       A third testbench (``tb_krl_fp_sop``) runs twenty parameter sets of
       ``krl_fp_sop``, the eleven that the design instantiates and nine other
       sizes, from 1 to 12 terms. On every vector ``res_o`` must equal, bit
       for bit, the exact sum of the products rounded once to nearest even,
       ``res_lo_o`` the exact residual rounded once, and ``res_tail_o`` the
       residual rounded once to 48 bits less ``res_lo_o``, each zero in a set
       without it. The three words must hold the sum to 2^-72 of itself, and
       tails of both signs against the low word must occur. The exact sum is an integer of 4,160 bits, and
       the rounding is checked both by the model and by a nearest-even
       rounding written apart from it. Besides random operands over the whole
       xf range (exact zeros, overflow, flush, carries into the next binade
       and sums near both ends), random vectors stack tiers of products far
       apart or near the distances at which the operator closes an empty span,
       with and without the tail.
       A tier is an exact pair, a product with both xf parts of its negation,
       a pair one ulp apart, a product with only the high part of its
       negation, or a single product. Every set of 3, 5 and 7 or more terms
       must see 1, 2 and 3 cancelled tiers above a result, and results must
       reach both ends of the exponent range, saturate and flush. The
       directed vectors include the triangles of ``cross_two_level`` at its
       nine (H, m) pairs, in the planes z = 0 and x = 0, with every sign
       flipped and with the rounded result subtracted as a ninth term, and
       rounding ties at 2^0, or in the residual at 2^-300, that a product
       near 2^-600 or 2^-700 breaks under one or two cancelled tiers.
   * - ``sfu``
     - log2, reciprocal and reciprocal square root against float64 within 2^-20
       (absolute for log2, relative for the others), over every mantissa of a
       binade and random operands, with the outputs for zero and infinity, log2
       never decreasing across binade edges, and a reset under traffic with a
       request in the first cycle after it. A second testbench checks the cone
       update bit for bit against a model of its rules, in the minimal build
       and with both features, with the registers changing every cycle.
   * - ``rob``
     - Per-warp order, one response per hit with its result, responses held
       under backpressure, tag frees in warp order and after the result, the
       head hint, one response per clock, two cycles from a head's result to
       its response, the same-cycle append and retire case, and a reset under
       traffic with an append in the first cycle after it. A second build with
       4 warps draws warps over the whole field, so hits whose warps share the
       low two bits keep their joint order and return with their full warp.
   * - ``regs``
     - Random APB traffic against a register model in the minimal build, with
       every output compared in every cycle, the status bits and counters fed
       by random response kinds, unmapped and misaligned addresses, and resets
       with an access in the first cycle after them. Each of the eight hit
       counters is forced to 0xFFFF_FFF0 for one cycle, since nothing in the
       register map can load it, and then fed events of its own kind until it
       must read 0xFFFF_FFFF and stay there. ``COUNT_8``, fed only by the
       gate, is not taken to saturation. The gate's registers,
       unmapped in this build, are covered by ``lod_gate`` and the top-level
       ``query_registers``.
   * - ``regs_header``
     - The register header that software includes, against the RTL: offsets,
       status codes, the ID and feature bits, reset values and writable masks,
       read through the register block of the full build.
   * - ``lod_gate``
     - The register block, the gate and the SFU reciprocal lane together.
       Random queries against a float64 model, matched where the margin exceeds
       2^-14 and otherwise limited to the levels that the margins allow,
       hand-worked special cases including two exact ties, width sweeps upward
       through every group, writes under traffic with queries in the cycle
       after them, the fixed latency, and resets with a query in the first
       cycle after them.
   * - ``ref_model``
     - The reference model on hand-computed cases and closed forms (λ, the
       status ranking, clamps, ``w_out`` rounding, curvature on spheres and
       flat mirrors, λ_minor and the major axis), its comparison tolerances and
       the pass and fail rules of the accuracy statistics.

Coverage
========

We measure line and branch coverage of the RTL with Verilator
(``--coverage-line``) and count the cover points with ``--coverage-user``. A
line counts as covered when any coverage point on it ran, and the branches are
the arms of ``if``, ``else``, ``case`` and ``?:``. The target is 90% of the
lines and 90% of the branches of every file of ``rtl/krl.f`` that is not
excluded, over the unit and top-level tests of the default and the minimal
build. Between them the two builds elaborate both sides of every feature
switch. Code that no build elaborates has no coverage points and is not
counted.

Krump-LOD's cover points are SVA ``cover property`` statements in bind modules
under ``dv/cover/``, bound into the RTL by ``krl_cover_binds.sv`` and
``krl_fp_cover_binds.sv``, so the RTL carries none of them. Every top-level
build reads them through ``dv/cover/krl_cover.f``, whose ``krl_cover.vlt``
turns coverage off in the testbench files to keep the compile time of an
instrumented build down. Every point must be hit at least once, counted by
its source line over every instance of its module and both builds, so a
point that only some instances can reach is not a miss. The points are:

* ``krl_intake_cover`` (76): all 128 tags in use, and each FP32 class (NaN,
  +inf, −inf, denormal, ±0) of each of the 15 hit fields (w, γ, t, d and the
  three vertices),
* ``krl_attr_fetch_cover`` (7): 128 reads outstanding, all 16 IDs
  outstanding, a beat of another ID inside a burst, SLVERR and DECERR on each
  beat,
* ``krl_desc_cache_cover`` (7): a merge onto a pending fill, every entry
  pinned or pending with a miss waiting, a base write in the allocation cycle,
  an invalidate of one texture and of every entry with merged waiters, a fill
  error with merged waiters, a full fill queue,
* ``krl_warp_lists_cover`` (1): append and retire of a warp's only tag in one
  cycle,
* ``krl_rob_cover`` (11): a warp with 32 tags in flight, the response port
  stalled with the output queue full, and each of the nine status codes,
* ``krl_cone_update_cover`` (6): λ at each clamp, a hit at the n·d clamp, a
  cone past its focus, zero area in world and in UV space,
* ``krl_lod_gate_cover`` (18): each FP32 class of the query's w, γ and t,
  answers at level 0 and at the group's top level, and a tie,
* ``krl_top_cover`` (2): a query in the cycle a group register or a table row
  is written,
* ``krl_fp_sop_cover`` (4) and ``krl_fp_mul_cover`` (3): the rounding
  outcomes below.

Rounding outcomes
-----------------

``krl_fp_sop`` (in ``krl_fp_sop_sum``) and ``krl_fp_mul`` round to nearest
even, flush and saturate in one package function, ``xf_round_pack``, and
Verilator places no line or branch points in package functions. We count its
outcomes instead with cover points bound onto the signals around the call
(the biased exponent, the mantissa, guard and sticky bits fed to it, and the
packed result). Each point asks for both the outcome and the result it must
give: saturation to infinity, a flush to a zero of the right sign, a rounding
carry into the exponent, and for the sum an exact zero from nonzero products.
A flush of the product only counts with two nonzero operands, because a zero
operand is also packed as a flush.

The operators have no valid, so every operator instance gets its own cover,
bound into the unit that owns it, and a point counts only in a cycle whose
pack step holds one of that unit's operations. The cover takes the unit's
valid bit for the cycle that presents the operands and delays it by the
operator's fixed depth to the pack step, five cycles in ``krl_fp_sop`` and two
in ``krl_fp_mul``. The geometry unit testbench also drives a checked vector
into operators of its own on every cycle, with a sum just below a power of two
every 1,024 cycles to reach the carry of ``krl_fp_sop``, and binds the same
cover modules to them in ``dv/cover/krl_geom_bench_binds.sv``.

Exclusions
----------

``dv/coverage_exclusions.tsv`` lists the code that is not counted, each entry
with its reason, and names a line by a pattern on its source text where it
can, so the entry follows later edits. There are four kinds:

* files with no procedural code and so no coverage points (``krl_pkg``, whose
  functions are called from continuous assignments, the ``krl_ram_1r1w``
  wrapper, the structural ``krl_sfu`` and ``krl_fp_sop``, and the simulation
  models of the register-file macros),
* the constant functions of ``krl_fp_sop_sum`` that size its carry-save tree
  at elaboration (``rows_after`` and ``csa_levels``) and never run in
  simulation,
* the padding arm of ``krl_lowest_set``, which only a width that is not a
  power of two can take,
* the implicit ``else`` of an assertion-only counter in ``krl_warp_lists``,
  which needs an eligible warp while no warp is picked.

Results
-------

The figures come from ``make coverage`` over the part of ``make test`` that it
reads, which is every unit testbench and every top-level test of the default
and minimal builds, all instrumented, from a clean-clone run of ``.ci/run``.
After the exclusions, 100% of 1,112 lines and 99.3% of 1,061 branches of
Krump-LOD were covered, every file has 100% of its lines, and every cover
point of both blocks (187) was hit, each also by a top-level test. Six files
are below 100% of their branches.

.. table:: Files below 100% of branches (``make coverage``)

   ===========================  ========  ========  =========
   File                         Branches  Covered   Open arms
   ===========================  ========  ========  =========
   ``rtl/krl_oct_decode.sv``    12        91.7%     1
   ``rtl/krl_major_axis.sv``    42        95.2%     2
   ``rtl/krl_curvature.sv``     46        95.7%     2
   ``rtl/krl_fp_sop_sum.sv``    39        97.4%     1
   ``rtl/krl_intake.sv``        43        97.7%     1
   ``rtl/krl_dispatch.sv``      80        98.8%     1
   ===========================  ========  ========  =========

Five open arms were in the triangle geometry before the current dispatcher
and sum of products: the zero input of ``int_to_fp`` and the small-residual
arm of ``half`` in ``krl_curvature``, both clamps of ``to_axis`` in
``krl_major_axis``, and the -32768 arm of ``magnitude`` in
``krl_oct_decode``. Each is an ``if`` whose body is an early ``return``, and
Verilator does not count such an arm, though the calls took them (4,763,736
calls of ``magnitude`` against 4,763,728 ``else`` arms in an earlier run, the
eight others being the -32768 codes of the ``cover`` test). The open arms of
``krl_fp_sop_sum``, ``krl_intake`` and ``krl_dispatch`` are new with the
exact sum and the paced hit port, and have not been traced to their lines.
We leave every open arm in the figures rather than exclude reachable lines.

Formal proofs
=============

``make formal`` runs SymbiYosys on one harness per unit in ``formal/``, at the
small sizes of ``krl_formal_pkg`` (8 tags, 2 warps, 2 AXI IDs, 4 descriptor
entries). Yosys reads only single-expression assertions, so each harness keeps
its own shadow state and constrains the unit's inputs to the rules that its
neighbours follow. The same properties are written as concurrent assertions at
the end of the RTL modules, where every simulation checks them at full size.
Each proof also has a cover run that reaches its interesting states, so that
the constraints are not vacuous.

.. list-table:: Formal proofs (``make formal``)
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Properties
     - Kind
   * - Tag free list
     - A tag is never handed out while in use, the free bitmap is exactly the
       set of tags not in use, and a free tag is offered within two cycles.
     - Full proof (PDR)
   * - Dispatch
     - The harness runs the dispatcher with 4 tags, to keep the per-tag keys
       small, and gives each head a key as the intake does: the slot count at
       any cycle from the one it becomes a head, at the latest when it becomes
       ready, with the head ready within 2 slots of its key. Keys are 5 bits
       wide and S is 1 slot, so fill picks are often given up. A ready warp
       head outside the fill class is dispatched within two cycles per
       possible ready head, plus two for each fill pick that may come between,
       one per ``FillShare`` picks, with report and held picks counted. The
       proofs set ``FillShare`` to 2, ``GiveUpMax`` to 2 and ``GiveUpFew`` to
       1, and leave the input that says whether few tags are in use free, so
       skipped slots and the early close come at any time. This is 4
       cycles with the 2 warps of the formal configuration and 10 cycles in a
       second run that allows 4 ready heads. A fill head is dispatched within
       2 × (``FillShare`` + ``GiveUpMax`` + 1) × T cycles for T tags, 40
       cycles in both runs, which is the bound that the RTL asserts, and the
       port is closed for at most 2T = 8 cycles at a time. A ready tag that
       is not a head is dispatched by the T-th rotating pick of another tag at
       the latest. Those picks come only while no head is ready, and such a
       tag otherwise leaves once it is a head. The fill bound needs the intake
       to keep the port closed while the dispatcher asks for it. The harness
       therefore assumes that a tag dispatched in that time does not become
       ready again, and it counts every other tag as allocated, since the
       intake can have all its tags in flight. The induction closes because
       the harness also bounds the picks a fill head can still wait, from its distance to
       the fill pointer, the share count and the given-up count while the
       port is open and from the tags not yet dispatched while it is closed,
       bounds the closed cycles by the tags dispatched in them, and bounds
       the rotating picks of a waiting tag from its distance to the rotating
       pointer. It also states that queued and held heads carry their own
       keys, which stay less than half the key range old. The first run has a
       report head in any pick cycle and the second none. Both cover runs
       reach a fill pick taken while another head waits. The first reaches
       its head bound, a report head picked ahead of the queue, a pick from
       the hold and a fill wait of 24 cycles, the longest there can be with
       two heads, because a share is given up only with a third head. The
       second reaches a head wait of 8 cycles, two short of its bound, and a
       fill wait of 34 cycles, six short of its bound, which keeps the cover
       depth at 38. It also reaches three new heads in one cycle, a share
       given up with its skipped accept slot, a closed port, a fill pick
       while it is closed and a closing of the full 8 cycles. The harness keeps a ready tag ready, in its class,
       and a ready head a head until dispatch, and marks no more heads than
       there are warps, which the warp list proof shows. The cover runs use
       Bitwuzla.
     - Full proof (k-induction, depth 24, and 14 for 4 heads)
   * - Descriptor cache
     - Each entry's pin count equals the tags pinned on it, no pinned or
       pending entry is allocated, at most one live entry per texture, every
       lookup is answered exactly once and every waiter sits on a pending
       entry whose fill is queued or in flight.
     - Full proof (k-induction, depth 8)
   * - Warp lists
     - Picks follow per-warp append order, each appended tag is picked once
       and no earlier than the cycle its result arrives, and a finished oldest
       tag is picked within one cycle while picks are enabled. The head hint
       marks the head of every busy warp, except that in the cycle after a
       pick it still marks the retired tag of that warp, so it never has more
       bits set than there are warps. The checker module
       ``krl_warp_lists_invariants`` states the lists' invariants so that the
       induction closes. The cover run reaches both warps' bounds and a hint
       with one bit per warp during a refill.
     - Full proof (k-induction, depth 2, Bitwuzla)
   * - Reorder buffer
     - Responses leave in per-warp order, once per appended hit, with that
       hit's result, and a finished oldest hit leaves within one cycle per
       warp plus one while the texture unit is ready, that is 3 cycles with
       the 2 warps of the formal configuration. The cover run reaches this
       bound for both warps, so it is exact. The harness reuses the warp list
       checker and adds invariants of the read stage, the rows of every tag in
       use, the output queue with its credits, the done flags, and how many
       cycles the oldest hit of each warp can still wait from where it is.
     - Full proof (k-induction, depth 2, Bitwuzla)
   * - Attribute fetch
     - Every request is issued once on the ID of its tag, record ready comes
       once per read, in order per ID and with the error of either beat, and
       no request is lost before AR. The harness places every waiting request
       exactly once in the queue RAM, the staged register or AR, and matches
       each ID FIFO to the reads that the memory side still owes on that ID.
     - Full proof (k-induction, depth 2, Bitwuzla)

Every proof is complete. The harnesses read the units' registers and RAM rows
by hierarchical name, since Yosys cannot read the implications of the RTL's
assertion sections. The invariants that describe the design itself are also
concurrent assertions in the RTL (the FIFO pointers in ``krl_fifo``, the
credit count, read stage and bypass of ``krl_rob``, and the queue pointers,
waiting requests and ID FIFOs of ``krl_attr_fetch``). The warp lists, reorder
buffer and attribute fetch proofs use Bitwuzla, because Yices had not
finished the first two after ten and six minutes and takes about four times
as long on the third. ``make formal`` also runs ``formal/equiv/run.sh``, which
applies mutant M26 to a copy under ``build/`` and proves it equivalent to the
product with Yosys's ``equiv_make`` and ``equiv_simple`` passes.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the tree
and runs the row's test, which must fail. The rows are one-line RTL faults
drawn by ``scripts/draw_mutants.py`` with ``shuf`` over the units' lines, each
with an operator from a fixed list, and they never touch the product. The
table's first 30 rows are Krump-LOD's, 16 of them in control logic, and each
names the unit test that must catch it. A mutant that survives is listed
with its reason in ``dv/mutants_waived.tsv``, and M26, proved equivalent, is
Krump-LOD's only one. Rows are only added, and a row leaves the table only when its line is gone or it
no longer builds. M03 left when the attribute read moved into the accept
cycle, and M31 was drawn in its place with the same script.
