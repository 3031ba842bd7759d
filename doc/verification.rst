======================
Krump-LOD verification
======================

We check the block at two levels. The hardest units have testbenches of their
own, with expected values from a model written in the testbench. The whole
block runs under a top-level testbench whose expected values come from one
transaction-level reference model in float64 (``real``) arithmetic, written
from the interface specification without reading the RTL. Every run has the
RTL's assertions on. The clocked modules use concurrent assertions, and the
two combinational pickers (``krl_lowest_set`` and ``krl_rr_pick``) use
deferred immediate ones. The top-level tests and the unit testbenches
of the descriptor cache, the gate, the register block, the reorder buffer and
the SFU start from random flop values (``+verilator+rand+reset+2``). The unit
testbenches of the intake, the attribute fetch, the geometry, the reference
model and the register header start with every flop at zero.

Top-level testbench
===================

The testbench in ``dv/tb/`` drives the block as its neighbours would:

* a traversal model draws rays over three scenes (random triangles, a textured
  plane and a concave mirror mesh), with warps interleaved or with the 32
  lanes of one warp back to back,
* an AXI memory model serves both read ports with random latency (uniform over
  50 to 200 cycles by default), reordering across IDs, interleaved beats,
  random stalls and injected SLVERR and DECERR,
* a texture-unit model stalls the response port at random,
* an APB driver writes and reads the registers and keeps a shadow of them.

The scoreboard predicts every response with the reference model when the hit
is accepted, and checks every field when the response leaves. It keeps one
queue per warp, so per-warp order and exactly-once delivery are checked on
every response. Where a register write, an invalidate or a descriptor base
write completes while a hit is in flight, the hit may match the prediction
with the old or the new value.
A cycle watchdog fails a run that stops making progress, and checkers on both
read ports fail an AR that changes or drops before ``ARREADY``, a burst of the
wrong length, size or attributes, ``RREADY`` low out of reset, more reads
outstanding than the port allows and a second descriptor read on an ID in use.

Each field is held to a bound around the model's value:

* the status must match,
* λ and λ_minor must be within 1/16 of a level (16 codes of s5.8) for status
  OK, and must match for other statuses,
* ``w_out`` must be within one FP32 ulp,
* ``γ_out`` must match, except where the curvature term applies. There it
  must be within 2^-16 (γ + 2 w_hit S) + 2^-126 of γ + 2κ w_hit, taking γ
  and w_hit as magnitudes and with S the curvature estimate whose numerator
  terms are replaced by the products of their vectors' lengths. Either sign
  of κ passes where \|(n̂0 + n̂1 + n̂2)·d\| ≤ 3·2^-16·\|d\|,
* the major axis must be the fixed (1, 0) where the model gives it (statuses
  other than OK, and d along the normal), and otherwise must have length 1
  within 2^-10 and, where the projection of d onto the triangle plane keeps at
  least 2^-10 of its length, components within 2^-10 of the model's.

The accuracy target, 1/64 of a level on 99.99% of hits, is checked by the
``accuracy`` test alone, and for λ_minor also by ``aniso_random``.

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

At every release of reset the testbench checks the reset rule. Every ready
and ``ARVALID`` toward a requester or the memory, and both ``RREADY``
outputs, must be low while ``rst_ni`` is low and in the first cycle after it
rises, and ``pready_o``, both ``RREADY`` outputs and, with the gate,
``query_ready_o`` must be high from the second cycle. Counting the first
cycle after reset as cycle 0, a hit presented in it must be accepted in cycle
2, the first even cycle with ready high, and a query in cycle 1. The reset
tests check both.

.. list-table:: Top-level tests (``dv/tests.list``)
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it drives and checks
   * - ``smoke``
     - 16 random-triangle hits of one warp, with no stalls.
   * - ``random``
     - 3,000 random-triangle hits with gaps between requests, texture-unit
       stalls in 30% of cycles and occasional stalls of 200 to 400 cycles. The
       status and error-counter registers must then agree with the responses.
   * - ``plane``, ``mirror``
     - 2,000 hits on the textured plane and on the concave mirror mesh, with
       texture-unit stalls, followed by the counter check. The mirror rays
       start inside or outside the sphere, and half of them carry converging
       cones, some of which pass their focus before the hit.
   * - ``warp_burst``
     - 2,048 hits with the 32 lanes of each warp back to back, and texture-unit
       stalls.
   * - ``errors``
     - Random hits with SLVERR or DECERR on one or both record beats (15% of
       records) and on descriptor fills (8% of hits), the directed numeric
       cases twice each, and eight groups of 12 hits merged on a failing fill
       with screened hits among them. The directed cases cover NaN, infinity
       and denormal on each input field, zero directions, bad UV records, thin
       and sliver triangles, grazing hits, zero areas in world and UV space,
       cones at and past their focus and λ saturation. The counters must agree,
       and fetch, descriptor, NaN and infinity statuses must all have been
       returned.
   * - ``backpressure``
     - 3,000 hits with texture-unit stalls in half the cycles and stalls of
       1,500 to 3,000 cycles. The run fails unless all 128 tags were in use at
       once, which stops the hit port.
   * - ``quiet_burst``
     - Ten rounds in which the hit port idles for 200 to 1,500 cycles, with
       the texture unit stalled for the first half of that time, and then
       sends 148 to 228 hits back to back while the texture unit stays
       stalled until every tag is taken. The bursts interleave warps, send the
       32 lanes of each warp back to back, or put every hit in one warp. In
       alternate rounds the block drains before the burst, and there the first
       128 accepts must come every two clocks.
   * - ``axi_stress``
     - 2,500 hits with read latencies of 1 to 300 cycles, gaps between R beats
       and ``ARREADY`` low in 40% of cycles each, fetch errors on 5% of
       records, failing fills on 3% of hits, 1,024 textures so that the cache
       misses and evicts, and texture-unit stalls. Counter check at the end.
   * - ``error_backpressure``
     - 2,400 random hits with SLVERR or DECERR on 30% of records and failing
       fills on 20% of hits, and eight groups of ten hits merged on a failing
       fill, every third of them with a failing record too. Read latencies
       are 20 to 250 cycles, with ``ARREADY`` low and gaps between R beats in
       20% of cycles. The texture unit stalls in 60% of cycles and sometimes
       for 600 to 1,200 cycles, and the second half of the hits spreads over
       1,024 textures. The run fails unless all 128 tags were in use and both
       error statuses were held by a stall. Counter check at the end.
   * - ``accuracy``
     - 100,000 random-triangle hits over the specification's input range,
       including aspect ratios up to 2^24, grazing hits near n·d = 2^-10 and
       cones past their focus, with no stalls. Hits with status OK inside the
       input range and with the unclamped λ inside the clamps are counted. At
       least 99.99% of them must be within 1/64 of the float64 λ and all within
       1/16, and every miss is printed. In the anisotropic build λ_minor is
       held to the same targets.
   * - ``monotonic``
     - 150 groups of 12 hits, each group with one triangle and record and a
       growing ``|w|``, sent in shuffled order. Within a group λ must never
       fall as ``|w_hit|`` grows. The groups keep w and γ·t of one sign, so no
       cone in this test is past its focus.
   * - ``registers``
     - Reset values, read-only and write-only registers, full writes and byte
       strobes, and unmapped and misaligned addresses, which must answer
       PSLVERR and change nothing. Then hits under new values of the bias,
       clamps and n·d clamp, writes of them under traffic, the sticky status
       bits and counters with their clear, a descriptor base write under
       traffic, invalidates of one texture and of all after a descriptor
       change, and invalidates while merged misses wait on a 400-cycle fill.
   * - ``desc_races``
     - A second lookup of a missing texture presented 0 to 98 cycles after the
       first, in steps of two, against a 60-cycle fill that fails for every
       third offset, then runs of six back-to-back misses to one texture with a
       screened hit among them, and 80 textures cycling through the 64 entries.
   * - ``invalidate_merged``
     - 48 rounds with descriptor reads of exactly 160 cycles and attribute
       reads of 10 to 40, so that merged hits wait on the fill alone. Each
       round sends 4 to 10 hits of a new texture, with a screened hit among
       them, changes the texture's descriptor and then invalidates that
       texture, or every entry, so that the write completes at one of twelve
       offsets from the edge that takes the fill's beat (120, 40, 8, 3, 2 and
       1 before, the same edge, and 1, 2, 3, 8 and 40 after). Hits accepted
       before the write completes may see either descriptor. The next hits of
       the texture are queued so that the first can be accepted in the cycle
       right after the write, and they must see the new descriptor and read
       it again. An invalidate of every entry also changes a second texture
       with hits waiting on their own fill, and the frequently used textures,
       whose later hits are held to the same rule. In half the rounds a
       second invalidate follows while the new fill is out, with a third
       group of hits. The first fill fails in about a third of the rounds and
       the later fills in another third. The run fails unless invalidates
       landed one edge before, at and one edge after a fill's return, and
       unless a quarter of the rounds had a hit accepted in the cycle after
       the invalidate.
   * - ``reset``
     - Four resets, each with a response stalled and reads outstanding on both
       ports, then a hit and an APB access presented in the first cycle after
       reset. The hit must be accepted in cycle 2. An access whose setup phase
       falls in the first cycle (a read of ``ID``, a read and a write of
       ``LOD_BIAS``) must complete with no wait state and the right value, and
       one whose access phase falls in it must see one wait state.
   * - ``reset_fill``
     - Six resets, each while at least four hits wait merged on a pending
       800-cycle descriptor fill. The descriptors change while reset is
       asserted, so hits of the same texture presented from the first cycle
       after reset must fetch again and see the new contents. The first must be
       accepted in cycle 2.
   * - ``reset_apb``
     - Reset in the setup phase and in the access phase of a write to each
       writable register and to ``INVALIDATE``, ``STATUS``, a counter and, with
       the gate, ``GATE_ADDR``, ``GATE_DATA``, a budget and a level count. Hits
       are in flight and the registers are away from their reset values. A read
       of the same register in the first cycle after reset must complete with
       no wait state and return the reset value, every register must then read
       its reset value, and the hit presented in the first cycle must be
       accepted in cycle 2.
   * - ``reset_points``
     - 24 resets, three at each of eight points of the traffic: beat 0 of an
       attribute burst taken and beat 1 not, a descriptor beat valid and not
       taken, just after a descriptor beat is taken, every tag in use with the
       response port stalled, a hit valid and ready before its accepting
       edge, ``ARVALID`` waiting on ``ARREADY`` with reads outstanding on
       both ports, just after a response is taken, and a hit held off with
       tags free because the descriptor entries wait on 400-cycle fills of
       more textures than there are entries. The traffic carries
       fetch and fill errors and, with the gate, queries at one per clock.
       Reset spans one to five rising edges, and the descriptors of the
       frequently used textures are rewritten while it is asserted. In
       alternate rounds the texture unit's ready and both ``ARREADY`` inputs
       stay high through reset and its first cycle, so that a response or a
       read left over from before reset would be taken there. A hit, a
       query and an APB access (a read of ``ID`` or ``LOD_BIAS``, or a write
       of ``LOD_BIAS``) are presented in the first cycle after reset. The hit
       must be accepted in cycle 2 and, after a bias write, use the new bias.
       The query must be accepted in cycle 1 and answered once, and the
       access must complete with no wait state.
   * - ``desc_base_change``
     - The 48-bit descriptor base changed ten times by two writes, in either
       order, under traffic. Hits accepted after the second write must see the
       new table, and hits between the writes the intermediate or the new one.
       At least one hit must be accepted between the writes.
   * - ``latency``
     - 300 descriptor hits one at a time, after a warm-up that fetches each
       texture the test uses. A response must leave within the read latency (AR
       to RLAST) plus 40 cycles of the hit's acceptance. Only hits that the
       limit covers are measured: descriptor filled before the accept, no older
       hit of the warp unanswered and the texture unit ready until the
       response, as the ports show them. The others are counted by reason, and
       at least half the hits must be measured. Hits accepted with at most 8
       unanswered must also take the next AXI ID in turn, which checks the tag
       allocation order.
   * - ``latency_warps``
     - The same limit with 4, 12 and 32 warps, 600 hits each, every warp
       holding one descriptor hit at a time, so that each hit is at its warp's
       head while others compete for dispatch. Here all hits must be measured,
       none may miss in the descriptor cache, and the tag order is checked as
       in ``latency``.
   * - ``throughput``, ``throughput_burst``
     - 6,000 hits with 91% descriptor hits and read latency of 50 to 200
       cycles, from a memory that returns a beat every cycle it has one due,
       with interleaved warps and with the 32 lanes of one warp back to back.
       The rate between the 20% and 80% points of the accepts must reach 0.495
       hits per clock. The test allows this 1% under one hit every two clocks
       for descriptor misses that bunch within the window. At most 10% of hits
       may read a descriptor. No queries run beside the hits. Each run also
       prints the even cycles without an accept by cause, the average tag
       occupancy and the mean tag life stage by stage. ``throughput_burst`` is
       a known failure.
   * - ``cone_mirror``
     - 1,600 hits on the mirror mesh with texture-unit stalls. Half are single
       hits, and the rest follow rays traced through up to four reflections on
       the mesh, each hit carrying the reference model's outgoing cone of the
       one before. Four directed sphere cases follow (convex, concave at its
       focus, past its focus, and all vertices at one point). The run fails if
       chained rays never hit one side of the mirror, if no cone is returned
       past its focus, or, with the curvature term, if fewer than 800 ``γ_out``
       values were checked against the curvature bound.
   * - ``cone_flat``
     - 1,600 secondary hits, alternating between the textured plane and flat
       mirrors far from the origin whose three vertex normals share one code,
       with two directed far mirrors every 64 hits. ``γ_out`` must equal γ bit
       for bit. With the curvature term the run also fails unless at least
       1,200 such checks and no bounded one were made.
   * - ``aniso_random``
     - 20,000 random-triangle hits with texture-unit stalls, and after each
       1,000 the 14 directed footprint cases (λ_minor at a small ratio and just
       inside, just beyond and far beyond the 16:1 limit, saturation at both
       ends, grazing hits at and below the n·d clamp, a ray in the triangle
       plane, straight-on and diagonal axes, collinear UV and world triangles,
       and a cone at its focus). In the anisotropic build λ_minor is held to
       the accuracy targets, and at least 10,000 axis directions must have been
       checked by component. In other builds this is a random-triangle run in
       which λ_minor must equal λ.
   * - ``query_registers``
     - Reset values of ``GATE_ADDR``, ``GATE_DATA`` and the 64 budgets and
       level counts, pointer reads and writes with byte strobes, data writes
       that step the level and wrap within the group, budgets and counts with
       each strobe pattern, and unmapped and misaligned addresses, all read
       back against the gate model. A data write with some strobes low must
       store zero in the unstrobed bytes, which queries then show. Then every
       group is programmed at random and takes 2,000 queries.
   * - ``query_random``
     - Four rounds, each programming all 64 groups at random and sending 6,000
       queries at one per clock with 3% idle cycles, beside 2,000 hits. Tables
       are sorted or not, with negative and zero errors, and budgets include
       zeros, negative values and powers of two. Level counts include 0 and 17
       to 31. Most widths lie near a level's threshold, and 1% of queries carry
       a NaN or infinite w. A query that reads a table row never written fails
       the run.
   * - ``query_monotonic``
     - Three rounds of 16 random groups, each taking 150 random widths and
       every threshold of the group with widths 2^-22 relative on either side
       of it, in shuffled order. Over the answers with status OK, a wider query
       must never get a lower level and equal widths must get one level,
       including answers inside the margin.
   * - ``query_special``
     - Hand-worked cases on 24 groups, each checked against its hand answer for
       both the gate model and the block: NaN, infinite and denormal inputs,
       zero widths, zero, infinite, NaN, negative and denormal budgets, NaN,
       infinite, negative, denormal and signed zero errors, level counts of 0,
       5, 16, 17 and 31, and a width that overflows FP32. The block's answers
       to four exact ties are counted and printed but not failed, because a tie
       lies inside the 2^-14 margin (the ``lod_gate`` unit test does fail a tie
       that goes to the coarser level). 300 random queries then wrap the query
       ID.
   * - ``query_writes``
     - 40 rounds of 800 queries, 90% to one of eight groups, with six writes to
       that group among them, 5 to 40 cycles apart: a budget, its top byte
       alone, a level count, its low byte alone, one table entry or a whole
       row. Queries accepted after a write completes, including the cycle right
       after it, are checked against the new values. The queries checked in the
       cycle right after a write must number at least half the writes. Queries
       in flight at a write are counted and not checked here.
   * - ``query_straddle``
     - Queries, mostly to one group, one per clock, while two or three of its
       registers are rewritten among them (mostly the budget and the level
       count, otherwise a table entry with one or both), back to back or a few
       cycles apart. A query accepted up to the cycle in which a write
       completes may see the old or the new value of each register on its own,
       so its level must equal the gate model's for one mix of old and new
       values. Answers that only a mix inside the margin explains are counted
       and not failed. Queries accepted after the last write must give the
       level of the new values alone. The widths are picked so that the mixes
       give different levels where they can. The run fails if more than 30 of
       its 300 rounds have no query checked after their writes, if fewer than
       2,400 straddling queries were checked, or if fewer than 75 straddled
       both a budget and a count write and were explained by one mix alone. It
       prints how many such answers each mix of old and new budget and count
       explained.
   * - ``query_apb_stream``
     - 30 rounds of 500 queries at one per clock, 90% to one group, beside
       1,500 hits. In each round a run of APB writes, each starting in the
       cycle after the one before completes, takes 12 random steps: a write
       of that group's budget or level count, a pointer write followed by up
       to 16 table entries of the group, a write of another group's budget,
       of ``LOD_BIAS`` or of ``ND_CLAMP``. Queries accepted after a write
       completes are checked against the new values, and hits accepted after
       a bias or clamp write must use it. At least 10 queries must be checked
       in the cycle after a write.
   * - ``query_reset``
     - Four resets, each with queries in flight, a response stalled and
       attribute reads outstanding. No answer may appear for the dropped
       queries. A query, a hit and an APB access are then presented in the
       first cycle after reset. The query must be accepted in cycle 1 and
       answered once, and the hit accepted in cycle 2. An access whose setup
       phase falls in the first cycle (reads of ``GATE_ADDR`` and a budget,
       which must be zero, and a write of a level count) must complete with no
       wait state, and one whose access phase falls in it must see one. The
       tables are then rewritten under traffic.
   * - ``cover``
     - Directed stimulus for cover points the other tests miss: infinities of
       both signs and zeros on every hit field, with the gate every FP32 class
       on every query field, octahedral codes of -32768, extents whose product
       rounds up a binade, descriptor base writes while lookups allocate, more
       missing textures than entries, and attribute reads on all 128 tags. The
       responses are checked as in every test. That the points are hit is
       checked by ``make coverage``.

Unit testbenches
================

.. list-table:: Unit testbenches (``dv/unit/``)
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it drives and checks
   * - ``intake``
     - Screening and the flushed operands, tag allocation and free, the ready
       rule (even cycles only, with a free tag and the lookup ready, and low in
       the first cycle after reset), the attribute request, warp append and
       position-phase outputs, and the dispatch of every cycle against a model
       of the head queue and the rotating pointer. Position results, records
       and descriptors arrive in varied orders over eight settings, each
       started by a reset, most of them under traffic. A tag that becomes ready
       alone must be dispatched within three cycles. The dispatch slots that
       warp heads and other tags wait are printed but not checked.
   * - ``attr_fetch``
     - The AXI master against a slave with random latency, reordering across
       IDs, interleaved beats, ``ARREADY`` stalls and long blocks, and SLVERR
       and DECERR on either beat. The ID (tag modulo 16), address, order and
       attributes of each AR, ``RREADY``, one done per read in the cycle after
       RLAST with the error of either beat, and the record read back, some of
       them twice, are all checked, with resets under traffic and a request in
       the first cycle after each. The runs repeat with the record buffer in
       flops. A second testbench checks the RAM wrapper in eight shapes, in
       macro and flop form, and the FIFO against a queue.
   * - ``desc_cache``
     - Every race of the design review's first finding, fill errors with merged
       waiters, invalidates against merged misses and in the cycle of a lookup
       or around a fill, base writes at six offsets from an allocation, then
       random traffic over 8, 90 and 400 textures and a reset under traffic. A
       descriptor read must come from a good fill of the tag's texture that its
       lookup may see, and an error status only from a failed fill.
   * - ``geom``
     - The FP32 operators against float64. The exact difference and the
       multiply must match bit for bit, and the sums of products must be
       correctly rounded, or within 1 ulp where the exponents spread past the
       operator's window. Both geometry phases run on random, thin and grazing
       triangles at their fixed latencies, with the cross product within 1 ulp,
       the dot products within 1/2 ulp of the rounded cross product and the
       log2 terms within a bound, and with a reset under traffic. A second
       testbench runs the curvature term and the major axis through both phases
       and the cone update with the real SFU lanes, in all four combinations of
       the two switches. ``γ_out`` must be within the bound of the top-level
       check, κ must have the right sign on spheres hit from outside and
       inside, and the axis must be within 2^-10 on slivers and ordinary
       triangles. λ itself is not checked there, and λ_minor only against λ (at
       most 4 levels below it).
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
       traffic with an append in the first cycle after it.
   * - ``regs``
     - Random APB traffic against a register model in the minimal build, with
       every output compared in every cycle, the status bits and counters fed
       by random response kinds, unmapped and misaligned addresses, and resets
       with an access in the first cycle after them. The gate's registers are
       unmapped in this build. The ``lod_gate`` unit test and the top-level
       ``query_registers`` test cover them.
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
build. The two builds elaborate both sides of every feature switch, because
the default build has every feature and the minimal build none. Code that no
build elaborates has no coverage points, so it is not counted at all.

The cover points are SVA ``cover property`` statements in bind modules under
``dv/cover/``, one module per unit and one per FP32 operator.
``dv/cover/krl_cover_binds.sv`` and ``dv/cover/krl_fp_cover_binds.sv`` bind
them into the RTL, so the RTL carries none of them, and every top-level build
reads them through ``dv/cover/krl_cover.f``. That list also holds
``dv/cover/krl_cover.vlt``, which turns coverage off in the testbench files.
The testbench's one large initial block otherwise dominates the compile
time of an instrumented build. There are 135 cover points, and every one must
be hit at least once. A point is counted by its source line, summed over
every instance of its module and over both builds, so a point that only some
instances can reach is not a miss.

Rounding outcomes
-----------------

``krl_fp_sop`` and ``krl_fp_mul`` round to nearest even, flush and saturate
in one package function, ``fp32_round_pack``, and Verilator places no line or
branch points in package functions. We count its outcomes with the cover
points of ``krl_fp_sop_cover`` and ``krl_fp_mul_cover`` instead. They are bound
by module onto the signals around the call (the biased exponent, the
mantissa, guard and sticky bits fed to it, and the packed result), and each
point asks for both the outcome and the result it must give. A flush of the
product only counts with two nonzero operands, because a zero operand is
also packed as a flush. The exact zero of a sum only counts when some
product of that sum was nonzero.

Note that the operators have no valid signal or reset, so a cycle that
carries no transfer can hit a point. In the top-level tests, operand
registers that reset does not clear start with random values, and these
reach the saturation points and the product flush. The geometry unit
testbench therefore reads the two cover modules and
``dv/cover/krl_fp_cover_binds.sv`` as well, and drives a checked vector into
its operators on every cycle. Every 1,024 cycles it replaces a random sum by
one just below a power of two that rounds up into the next binade, because
its random sums did not reach the carry of ``krl_fp_sop``.

Exclusions
----------

``dv/coverage_exclusions.tsv`` lists the code that is not counted, each
entry with its reason. Where possible a line is named by a pattern on its
source text, so the entry follows later edits. There are four kinds:

* files with no procedural code, which carry no coverage points at all
  (``krl_pkg``, whose functions are called from continuous assignments and
  whose rounding outcomes have cover points of their own, the
  ``krl_ram_1r1w`` wrapper, the structural ``krl_sfu``, and the simulation
  models of the register-file macros),
* constant functions that size carry-save trees and pipelines at elaboration
  (``max_of``, ``rows_after`` and ``csa_levels``), which never run in
  simulation,
* the padding arm of ``krl_lowest_set``, which only a width that is not a
  power of two can take,
* the implicit ``else`` of an assertion-only counter in ``krl_warp_lists``,
  which needs an eligible warp while no warp is picked.

Results
-------

The figures below come from ``make coverage`` over the data of ``make test``
(every unit testbench and every top-level test of the default and minimal
builds) in one run of ``.ci/run`` in a fresh clone. Lines and branches are
counted per RTL file, after the exclusions. Over all files, 100% of 991
lines and 99.3% of 958 branches were covered.

.. list-table:: Line and branch coverage per RTL file (``make coverage``)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - File
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``rtl/krl_pkg.sv``
     - excluded
     -
     -
     -
   * - ``rtl/macros/fakeregfile_128x64.sv``
     - excluded
     -
     -
     -
   * - ``rtl/macros/fakeregfile_64x64.sv``
     - excluded
     -
     -
     -
   * - ``rtl/krl_ram_1r1w.sv``
     - excluded
     -
     -
     -
   * - ``rtl/krl_ram_1r1w_mask.sv``
     - 10
     - 100.0%
     - 8
     - 100.0%
   * - ``rtl/krl_fifo.sv``
     - 11
     - 100.0%
     - 17
     - 100.0%
   * - ``rtl/krl_lowest_set.sv``
     - 8
     - 100.0%
     - 2
     - 100.0%
   * - ``rtl/krl_rr_pick.sv``
     - 7
     - 100.0%
     - 2
     - 100.0%
   * - ``rtl/krl_screen.sv``
     - 14
     - 100.0%
     - 6
     - 100.0%
   * - ``rtl/krl_tag_alloc.sv``
     - 18
     - 100.0%
     - 20
     - 100.0%
   * - ``rtl/krl_dispatch.sv``
     - 35
     - 100.0%
     - 46
     - 97.8%
   * - ``rtl/krl_intake.sv``
     - 15
     - 100.0%
     - 16
     - 100.0%
   * - ``rtl/krl_attr_fetch.sv``
     - 37
     - 100.0%
     - 43
     - 100.0%
   * - ``rtl/krl_desc_cache.sv``
     - 58
     - 100.0%
     - 57
     - 100.0%
   * - ``rtl/krl_fp_lzc.sv``
     - 8
     - 100.0%
     - 4
     - 100.0%
   * - ``rtl/krl_fp_two_diff.sv``
     - 19
     - 100.0%
     - 17
     - 100.0%
   * - ``rtl/krl_fp_sop.sv``
     - 26
     - 100.0%
     - 15
     - 100.0%
   * - ``rtl/krl_fp_mul.sv``
     - 6
     - 100.0%
     - 4
     - 100.0%
   * - ``rtl/krl_geom_pos.sv``
     - 59
     - 100.0%
     - 57
     - 98.2%
   * - ``rtl/krl_oct_decode.sv``
     - 10
     - 100.0%
     - 12
     - 91.7%
   * - ``rtl/krl_curvature.sv``
     - 49
     - 100.0%
     - 40
     - 95.0%
   * - ``rtl/krl_major_axis.sv``
     - 26
     - 100.0%
     - 29
     - 93.1%
   * - ``rtl/krl_geom_attr.sv``
     - 33
     - 100.0%
     - 25
     - 100.0%
   * - ``rtl/krl_sfu_table.sv``
     - 265
     - 100.0%
     - 260
     - 100.0%
   * - ``rtl/krl_sfu_lane.sv``
     - 37
     - 100.0%
     - 38
     - 100.0%
   * - ``rtl/krl_sfu.sv``
     - excluded
     -
     -
     -
   * - ``rtl/krl_lod_gate.sv``
     - 35
     - 100.0%
     - 27
     - 100.0%
   * - ``rtl/krl_cone_update.sv``
     - 52
     - 100.0%
     - 58
     - 100.0%
   * - ``rtl/krl_warp_lists.sv``
     - 51
     - 100.0%
     - 53
     - 100.0%
   * - ``rtl/krl_rob.sv``
     - 18
     - 100.0%
     - 20
     - 100.0%
   * - ``rtl/krl_regs.sv``
     - 81
     - 100.0%
     - 80
     - 100.0%
   * - ``rtl/krl_top.sv``
     - 3
     - 100.0%
     - 2
     - 100.0%

Six of the seven branches left open are in the triangle geometry: the zero
input of ``int_to_fp`` and the small-residual arm of ``half`` in
``krl_curvature``, the underflow arm of ``rescale`` in ``krl_geom_pos``, both
clamps of ``to_axis`` in ``krl_major_axis``, and the -32768 arm of
``magnitude`` in ``krl_oct_decode``. Each is an ``if`` whose body is an early
``return``, and Verilator does not count such an arm. The calls did take them:
in every case the function body ran more often than its ``else`` arm (for
example 3,304,704 calls of ``magnitude`` against 3,304,696 ``else`` arms, the
eight others being the -32768 codes of the ``cover`` test). We leave them in
the figures rather than exclude reachable lines.
The seventh is the saturating arm of the head-wait counter in
``krl_dispatch``, which only runs if the wait bound that its assertion checks
is exceeded.

The counts below were taken once, on instrumented top-level builds of the
default and minimal configurations of an earlier RTL, and are the sum over
both builds. The tests named are those with the most hits. ``make coverage``
does not print counts, but checks on every run that each point is hit at
least once.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 36 12 18

   * - Cover point
     - Event
     - Count
     - Tests with most hits
   * - ``merge_onto_fill_c``
     - A lookup merges onto a pending fill
     - 5,577
     - ``reset``, ``registers``
   * - ``invalidate_tex_merged_c``
     - Invalidate of one texture while merged waiters are pending
     - 4
     - ``registers``
   * - ``invalidate_all_merged_c``
     - Invalidate of every entry while merged waiters are pending
     - 4
     - ``registers``
   * - ``fill_error_merged_c``
     - Fill error on an entry with merged waiters
     - 182
     - ``errors``, ``registers``
   * - ``base_write_at_alloc_c``
     - Descriptor base write in the allocation cycle
     - 8
     - ``cover``
   * - ``every_entry_busy_with_miss_c``
     - Every entry pinned or pending with a miss waiting
     - 8,529
     - ``axi_stress``, ``cover``
   * - ``fill_queue_full_c``
     - Fill queue full
     - 1,866
     - ``cover``, ``axi_stress``
   * - ``all_reads_outstanding_c``
     - 128 reads outstanding
     - 298
     - ``cover``
   * - ``all_ids_outstanding_c``
     - All 16 IDs outstanding at once
     - 668,544
     - ``accuracy``, ``aniso_random``
   * - ``beats_interleaved_c``
     - A beat of another ID between the two beats of a burst
     - 618,435
     - ``accuracy``, ``aniso_random``
   * - ``slverr_beat0_c``
     - SLVERR on beat 0
     - 498
     - ``registers``, ``errors``
   * - ``slverr_beat1_c``
     - SLVERR on beat 1
     - 453
     - ``registers``, ``errors``
   * - ``decerr_beat0_c``
     - DECERR on beat 0
     - 487
     - ``registers``, ``errors``
   * - ``decerr_beat1_c``
     - DECERR on beat 1
     - 486
     - ``registers``, ``errors``
   * - ``all_tags_in_use_c``
     - All 128 tags in use
     - 95,361
     - ``backpressure``, ``random``
   * - ``warp_all_lanes_c``
     - A warp with 32 tags in flight
     - 31,215
     - ``throughput_burst``, ``warp_burst``
   * - ``append_at_only_retire_c``
     - Append and retire of a warp's only tag in one cycle
     - 48
     - ``accuracy``, ``registers``
   * - ``stalled_queue_full_c``
     - Response port stalled with the output queue full
     - 103,099
     - ``backpressure``, ``random``
   * - ``status_ok_c``
     - Status OK returned
     - 325,946
     - ``accuracy``, ``aniso_random``
   * - ``status_world_degen_c``
     - Status WORLD_DEGEN returned
     - 62
     - ``aniso_random``, ``errors``
   * - ``status_uv_degen_c``
     - Status UV_DEGEN returned
     - 48
     - ``aniso_random``, ``errors``
   * - ``status_nan_c``
     - Status ERR_NAN returned
     - 168
     - ``errors``, ``desc_races``
   * - ``status_inf_c``
     - Status ERR_INF returned
     - 124
     - ``errors``, ``cover``
   * - ``status_zero_dir_c``
     - Status ERR_ZERO_DIR returned
     - 12
     - ``errors``
   * - ``status_fetch_c``
     - Status ERR_FETCH returned
     - 1,443
     - ``registers``, ``errors``
   * - ``status_desc_c``
     - Status ERR_DESC returned
     - 1,004
     - ``errors``, ``registers``
   * - ``status_record_c``
     - Status ERR_RECORD returned
     - 16
     - ``errors``
   * - ``lod_lower_clamp_c``
     - λ at the lower clamp
     - 1,766
     - ``registers``
   * - ``lod_upper_clamp_c``
     - λ at the upper clamp
     - 3,280
     - ``registers``
   * - ``nd_clamp_c``
     - A hit at the n·d clamp
     - 2,009
     - ``registers``, ``accuracy``
   * - ``past_focus_c``
     - A cone past its focus
     - 54,283
     - ``accuracy``, ``aniso_random``
   * - ``world_area_zero_c``
     - Zero area in world space
     - 62
     - ``aniso_random``, ``errors``
   * - ``uv_area_zero_c``
     - Zero area in UV space
     - 48
     - ``aniso_random``, ``errors``
   * - ``level_zero_c``
     - Answer at level 0
     - 20,840
     - ``query_writes``, ``query_random``
   * - ``level_top_c``
     - Answer at the group's top level
     - 24,612
     - ``query_writes``, ``query_random``
   * - ``level_tie_c``
     - A level error equal to the scaled width (a tie)
     - 110
     - ``query_monotonic``, ``cover``
   * - ``query_at_group_write_c``
     - Query in the cycle a group register is written
     - 160
     - ``query_writes``
   * - ``query_at_table_write_c``
     - Query in the cycle a table row is written
     - 651
     - ``query_writes``, ``query_registers``

.. list-table:: FP32 class cover points, count and test with most hits
   :header-rows: 1
   :widths: 15 17 17 17 17 17

   * - Field
     - NaN
     - +inf
     - −inf
     - Denormal
     - ±0
   * - w
     - 24 (``errors``)
     - 6 (``errors``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 8 (``cover``)
   * - γ
     - 8 (``desc_races``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 108 (``aniso_random``)
   * - t
     - 8 (``desc_races``)
     - 10 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 4 (``cover``)
   * - d.x
     - 24 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 8 (``errors``)
     - 44 (``errors``)
   * - d.y
     - 8 (``desc_races``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 8 (``errors``)
     - 412 (``aniso_random``)
   * - d.z
     - 6 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 8 (``errors``)
     - 72 (``aniso_random``)
   * - p0.x
     - 22 (``errors``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 554 (``aniso_random``)
   * - p0.y
     - 6 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 860 (``aniso_random``)
   * - p0.z
     - 6 (``errors``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 6,208 (``plane``)
   * - p1.x
     - 22 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 122 (``plane``)
   * - p1.y
     - 6 (``errors``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 730 (``aniso_random``)
   * - p1.z
     - 6 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 6,208 (``plane``)
   * - p2.x
     - 6 (``errors``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 572 (``aniso_random``)
   * - p2.y
     - 10 (``errors``)
     - 2 (``cover``)
     - 6 (``errors``)
     - 4 (``errors``)
     - 492 (``mirror``)
   * - p2.z
     - 6 (``errors``)
     - 6 (``errors``)
     - 2 (``cover``)
     - 4 (``errors``)
     - 6,082 (``plane``)
   * - query w
     - 321 (``query_writes``)
     - 318 (``query_writes``)
     - 1 (``cover``)
     - 3 (``query_special``)
     - 23,494 (``query_writes``)
   * - query γ
     - 2 (``cover``)
     - 2 (``cover``)
     - 2 (``cover``)
     - 2 (``cover``)
     - 23,805 (``query_writes``)
   * - query t
     - 2 (``cover``)
     - 3 (``query_special``)
     - 1 (``cover``)
     - 2 (``cover``)
     - 3 (``query_special``)

The rounding outcome points were counted separately, with the instrumented
builds of ``make test`` run by hand (``dv/unit/geom/run.sh`` and
``dv/run_tests.sh``), on the geometry unit testbench (the operator bench and
the bench with both features) and on five top-level tests of the default
build (``smoke``, ``random``, ``plane``, ``accuracy`` and ``cover``). The
other top-level tests and the minimal build were not part of this count.

.. list-table:: Rounding outcome cover points, counts summed over every instance
   :header-rows: 1
   :widths: 22 36 14 14 14

   * - Cover point
     - Event
     - Operator bench
     - Feature bench
     - Five top-level tests
   * - ``krl_fp_sop_cover`` ``saturate_c``
     - Sum saturated to infinity
     - 90,826
     - 0
     - 1,728
   * - ``krl_fp_sop_cover`` ``flush_c``
     - Tiny sum flushed to a zero of its sign
     - 112,534
     - 29,431
     - 355,506
   * - ``krl_fp_sop_cover`` ``carry_c``
     - Rounding carries into the exponent
     - 585
     - 1,684
     - 11,982
   * - ``krl_fp_sop_cover`` ``cancel_zero_c``
     - Nonzero products cancel to an exact zero
     - 86,432
     - 5,832
     - 19,514
   * - ``krl_fp_mul_cover`` ``saturate_c``
     - Product saturated to infinity
     - 9,224
     - 0
     - 65
   * - ``krl_fp_mul_cover`` ``flush_c``
     - Product of nonzero operands flushed to a zero of its sign
     - 7,211
     - 0
     - 40
   * - ``krl_fp_mul_cover`` ``carry_c``
     - Rounding carries into the exponent
     - 7,720
     - 0
     - 0

We ran the same five tests again from a zero initial state
(``+verilator+rand+reset+0``). No test flushed a product, and only ``cover``
still saturated (2 products and 253 sums), so the remaining top-level hits of
these three points came from the random initial state.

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
     - A ready warp head is dispatched within two cycles per possible ready
       head, that is 4 cycles with the 2 warps of the formal configuration
       and 8 cycles in a second run that allows 4 ready heads. Both cover
       runs reach their bound, so it is exact, and the second also reaches
       three new heads in one cycle. The harness constrains every tag (a
       ready tag stays ready and a ready head stays a head until dispatched,
       and dispatch clears ready) and allows one ready head per warp, which
       the warp list proof shows. Its queue invariants read the dispatcher's
       registers by hierarchical name.
     - Full proof (k-induction, depth 12)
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
       pick it still marks the retired tag of that warp instead of the new
       head, so it never has more bits set than there are warps. A checker
       module, ``krl_warp_lists_invariants``, states the lists' invariants
       (each listed tag's link, place in its warp and done flag, and each
       warp's head, second and tail) so that the induction closes. The cover
       run reaches both warps' bounds and a hint with one bit per warp during
       a refill.
     - Full proof (k-induction, depth 2, Bitwuzla)
   * - Reorder buffer
     - Responses leave in per-warp order, once per appended hit, with that
       hit's result, and a finished oldest hit leaves within one cycle per
       warp plus one while the texture unit is ready, that is 3 cycles with
       the 2 warps of the formal configuration. The cover run reaches this
       bound for both warps, so it is exact. The harness instantiates the
       same warp list checker on the lists inside the reorder buffer and adds
       the invariants of the read stage, the lane and result rows of every
       tag in use, the output queue (each entry's place in its warp's order,
       and the credits) and the done flag of every hit. The
       wait bound closes through the number of cycles that the oldest hit of
       a warp can still wait, which follows from where it is. In the output
       queue that is its position, in the read stage the number of queued
       responses (at least one), and at the head of its list two cycles plus
       one per warp ahead of it in the round-robin order, plus one behind a
       full queue. The round-robin pointer always sits just after the warp of
       the youngest picked hit, which is another warp when the queue is
       full, so behind a full queue one warp fewer can be ahead.
     - Full proof (k-induction, depth 2, Bitwuzla)
   * - Attribute fetch
     - Every request is issued once on the ID of its tag, record ready comes
       once per read, in order per ID and with the error of either beat, and
       no request is lost before AR. The harness states that every waiting
       request sits exactly once in the queue RAM, the staged register or AR,
       that each ID FIFO holds the reads that the memory side still owes on
       that ID plus the read whose last beat is in the beat register, and
       how each ID's burst and error bits follow the beats.
     - Full proof (k-induction, depth 2, Bitwuzla)

Every proof is complete. The invariants that make the induction close read
the units' registers and RAM rows by hierarchical name in the harness, since
Yosys cannot read the implications of the RTL's assertion sections. Those that
describe the design itself are also written as concurrent assertions at the
end of the RTL modules, so that every simulation checks them at full size: the
FIFO pointers against the count in ``krl_fifo``, the credit count, read stage
and bypass of ``krl_rob``, and in ``krl_attr_fetch`` the queue pointers, every
waiting request's place and each ID FIFO against the reads outstanding on its
ID. The warp lists, reorder buffer and attribute fetch proofs use Bitwuzla,
because Yices had not finished the first two after ten and six minutes and
takes about four times as long on the third. The reorder buffer proof is the
longest run of ``make formal``, at about 80 to 110 seconds.

``make formal`` also runs ``formal/eqy/run.sh``, which applies mutant M26 to
a copy under ``build/`` and proves it equivalent to the product with eqy.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the tree
and runs the row's test, which must fail. The rows are one-line RTL faults
drawn by ``scripts/draw_mutants.py`` with ``shuf`` over the units' lines, each
with an operator from a fixed list, and they never touch the product. The
table has 30 rows, 16 of them in control logic, and each names the unit test
that must catch it. A mutant that survives is listed with its reason in
``dv/mutants_waived.tsv``, and M26, proved equivalent, is the only one. Rows
are only added, and a row leaves the table only when its line is gone or it
no longer builds. M03 left when the attribute read moved into the accept
cycle, and M31 was drawn in its place with the same script.
