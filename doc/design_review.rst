==============
Design review
==============

The plan was reviewed before design work against the requirements and the
plan alone. Each row below is a fault the review showed with a
concrete case, the fix now in the design, and the test or run that covers it.
Rows 15 to 17 come from a second reading of the plan, and rows 18 and 19
from a reading of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The descriptor lookup compares in one stage and acts in the next. Two
       back-to-back misses to one texture both allocate, a lookup can match an
       entry the previous lookup evicts, and a fill landing between compare
       and act leaves a merged hit unwoken.
     - high
     - Lookups at most every second clock. The acting stage decides and counts
       fills, fill errors, invalidates, base writes and the previous
       allocation since the compare. Wakeup follows the acting stage.
     - Descriptor cache unit test (directed races). Top-level test
       ``desc_races`` (second lookup at every offset against a fill).
   * - 2
     - A fill error made a pinned entry invalid, so it was reallocated while
       hits still held pins, and a later hit read another texture's descriptor
       with good status.
     - high
     - A fill error marks the entry stale and in error, never reallocated
       while pinned. A per-tag pin bit makes every pinned hit unpin exactly
       once. Allocation asserts a zero pin count.
     - Descriptor cache unit test and its pin assertions. Top-level test
       ``errors``.
   * - 3
     - A tag made ready by a descriptor error retired and was reused while its
       attribute read was still outstanding, so old beats landed in the new
       hit's record.
     - high
     - A tag is ready only after its position phase, its RLAST and its lookup.
       Errors set status only.
     - Top-level tests ``errors`` and ``axi_stress``. Intake assertions on the
       ready rule.
   * - 4
     - The curvature estimate ignored which side the ray hits, so a concave
       mirror spread the reflected cone instead of focusing it.
     - high
     - κ is negated when the ray meets the side the normals point away from.
     - Top-level test ``cone_mirror`` (mirror mesh from both sides, cones past
       their focus) and the geometry unit test (spheres from inside and
       outside, κ = ±1/R).
   * - 5
     - With all outputs computed after the read, the full build missed the
       latency target by about 3 cycles.
     - high
     - Two phases. The position phase runs while the read is outstanding.
     - Top-level test ``latency`` in all eight builds, and ``latency_warps``
       in the default and minimal builds.
   * - 6
     - Thin triangle p0 = (−3·2^-26, 0, 0), p1 = (1, 1, 0),
       p2 = (0.5, 0.5 + 2^-23, 0) with FP32 edges gives λ off by 0.35.
     - high
     - Exact edge differences as high and low pairs, and cross products from
       the exact partial products with one rounding.
     - The directed case ``thin_triangle`` in ``errors`` and in the geometry
       unit test. Random slivers up to an aspect ratio of 2^24 in
       ``accuracy``.
   * - 7
     - Records alone fill the 256-bit port at one hit every two clocks, so
       descriptor fills on the same port cap the rate.
     - high
     - Descriptors have their own read port.
     - Top-level test ``throughput``.
   * - 8
     - By Little's law 128 tags carry 0.5 hits per clock only if a hit lives
       256 clocks or less on average, and back-to-back lanes of one warp leave
       little margin.
     - high
     - Position phase during the read, RLAST-to-dispatch bypass, warp heads
       dispatched first, the attribute read sent in the accept cycle, a head
       retired in the cycle its result is written, the tag returned from a flop
       one cycle after the retire pick and offered to the allocator in that
       cycle, and tags allocated round-robin over the AXI IDs.
     - Top-level tests ``throughput`` and ``throughput_burst``. The second
       misses the target and is in the known-issues list.
   * - 9
     - Dispatch by tag number let a warp head wait behind younger tags that
       cannot retire before it.
     - medium
     - Ready warp heads first, oldest first through a queue of ready heads,
       then any ready tag from a rotating pointer.
     - Dispatcher assertions (head first, oldest head first, head wait bound)
       and the dispatch proof. Intake unit test (dispatch against a model of
       the head queue). ``warp_burst`` and ``random``.
   * - 10
     - A descriptor base write left old descriptors cached.
     - medium
     - A base write marks every entry stale. Invalidate also has an
       all-entries form.
     - Descriptor cache unit test. Top-level test ``registers`` changes the
       base low word under traffic, and ``desc_base_change`` changes the
       48-bit base by two writes under traffic.
   * - 11
     - λ_minor built from the clamped λ gave 8 where 10 was right, and left
       the s5.8 range near λ_min.
     - medium
     - λ_minor from the unclamped sum, limited to 16:1, then clamped.
     - Cone update testbench of the ``sfu`` unit test (both clamps, the n·d
       clamp, the 16:1 limit) and top-level test ``aniso_random``.
   * - 12
     - "λ never decreases as \|w\| grows" conflicts with the formula past the
       focus.
     - medium
     - The invariant is stated on \|w_hit\| (*Krump-LOD interface*, section
       Accuracy and invariants).
     - Top-level test ``monotonic``.
   * - 13
     - An append to a warp whose only tag retires in the same cycle could be
       lost.
     - low
     - The new tag becomes the head.
     - Reorder buffer unit test (directed case).
   * - 14
     - Without the gate the query port had no behaviour, and the group table
       could not serve APB reads.
     - low
     - Query ready stays low without the gate, and the table is write-only.
     - Lint and elaboration of all eight feature combinations, the minimal
       build's top-level run, and the gate unit test (write-only table).
   * - 15
     - A flat mirror far from the origin gets a false curvature when q_k is
       formed from positions in FP32 (p0 = (1000, 0, 0) gives \|κ\| ≈ 0.12).
     - medium
     - q1 = 2·p1 − p0 − p2 and q2 = 2·p2 − p0 − p1 are each one exact sum of
       the positions rounded once, which equals 2·e1 − e2 and 2·e2 − e1 of
       the exact edges, and the numerator is formed as
       (n̂1 − n̂0)·q1 + (n̂2 − n̂0)·q2, so equal normals give exactly zero.
     - Top-level test ``cone_flat`` (this mirror from both sides, γ_out = γ
       bit for bit) and the geometry unit test.
   * - 16
     - A hit dispatched on an arbitrary cycle after RLAST can meet an earlier
       hit in a time-shared operator that cannot stall.
     - high
     - Hits are accepted and dispatched only on even cycles of one shared
       phase bit, so every shared operator sees a fixed pattern.
     - Top-level and intake assertions on the even-cycle rule. ``axi_stress``
       returns RLAST on random cycles.
   * - 17
     - A lookup allocating in the cycle a base write completes forms its fill
       address from the old base, and the entry stays valid afterwards.
     - medium
     - Such an entry is marked stale with every other entry.
     - Descriptor cache unit test (base write in the allocation cycle).
   * - 18
     - Six readies (the hit, query and APB ports, both RREADYs and the
       internal lookup ready) were formed from ``rst_ni`` through logic. A
       glitch on the reset net reached the ports as a protocol glitch, and
       ``pready_o`` had no timed path once the reset was a false path.
     - medium
     - Each ready comes from a flop that reset clears and the first clock
       after reset sets, so every ready is low in the first cycle after reset.
       *Krump-LOD interface*, section Clock and reset, states the first
       cycles.
     - Top-level tests ``reset``, ``query_reset``, ``reset_fill`` and
       ``reset_apb``, and the reset rule checked at every release of reset in
       every top-level test. Unit tests of the five units that own a ready
       (intake, attribute fetch, descriptor cache, gate and register block).
   * - 19
     - The cone table row was 535 bits in every build, so a build without the
       curvature term or the anisotropic footprint stored constant-zero
       columns in register-file macros.
     - low
     - Each cone group has its own table, present only in the builds that use
       it, and the record buffer and result rows hold only the field groups
       of the build's features. The minimal build places 10 register files
       instead of 16.
     - Lint and elaboration of all eight builds, and every top-level test of
       the minimal build.

Short reads and the internal float
==================================

Two later changes of the architecture were reviewed in the same way before
their RTL: dispatch on a position report with the cone table split into
groups read at fixed attribute cycles, so that a hit with a short attribute
read meets the latency target, and one internal float with an 11-bit exponent
for the whole hit path, so that no intermediate of a screened hit leaves its
range. Cycles below are counted from the accept cycle A, and R is the RLAST
handshake. Rows 28 and 29 come from the RTL work on the operators, rows 30 to
33 from a reading of the operators' RTL, and row 34 from the synthesis of the
whole block.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - A cached hit with a 60-cycle read waits in the head queue while
       warps 1 to 31 send one hit with w = NaN every even cycle. Each
       screened hit becomes ready at its position report and was to be
       picked first, so the cached hit waits as long as the stream lasts.
     - high
     - Hits with an error status go to the fill class and are never picked
       ahead of a prompt head.
     - Top-level test ``latency_stream`` (case A), the intake unit test's
       screened stream.
   * - 21
     - The same cached hit behind a stream of cached hits with 2-cycle
       reads, each ready at its position report.
     - high
     - Earliest deadline first. Every head is keyed by the pick slot in
       which it first had its record, descriptor and head status, and the
       pick takes the earliest key of the queue front, the report head and a
       held report head. The record's two R beats move the later reads, so
       the stream keeps its slack.
     - ``latency_stream`` (case A2), the intake unit test's cached stream,
       the dispatch proof (earliest key picked).
   * - 22
     - With every read at 2 cycles and a new report head at every pick, a
       report head passed over by one fill pick lost its place to the next
       report head and missed the bound.
     - high
     - A report head that loses waits in a hold and keeps its key. A fill
       pick is taken only while the earliest prompt key has a spare slot for
       each waiting candidate.
     - ``latency_stream`` (case B), ``latency_contend``, the intake unit
       test's late stream.
   * - 23
     - The plan's figures took the bound as R + 40. The interface counts the
       read from the cycle after acceptance, so the bound is R + 39.
     - low
     - Slack is counted against R + 39, and the tests measure the read as
       the interface does.
     - ``latency_short``, ``latency_contend``, ``latency_stream``.
   * - 24
     - With FP32 lanes the split tables would bring back the range faults
       (F up to 2^555, unscaled q up to 2^131, B up to 2^392).
     - medium
     - The curvature and axis tables hold xf lanes, and the intake places
       their register files.
     - ``range_extreme``, ``range_random``, the intake unit test.
   * - 25
     - A screened hit with w = +∞ carries an infinity into the xf operators.
     - medium
     - None needed. The conversion from FP32 reads exponent 255 as 2^128, as
       the FP32 operators did, so every product and sum stays in the xf
       range, and the status replaces the outputs.
     - Top-level test ``errors`` with the operators' range assertions on.
   * - 26
     - A w_hit below 2^-126 was to be flushed as a flag only, so F used the
       tiny value and ``gamma_out`` came out near 2^-109.5 instead of γ.
     - high
     - The xf w_hit itself is flushed to zero before its log, F and
       ``w_out``.
     - ``range_extreme`` (``w_hit_flush``).
   * - 27
     - The saturation and flush arms of the edge difference were to be kept
       for their mutants, though no FP32 input reaches them.
     - low
     - The arms are removed, and their mutant row left the table.
     - ``make mutants``.
   * - 28
     - p0 = (2^-110, 0, 0), p1 = (2^80, 2^80, 0), p2 = (2^81, 2^81, 0):
       the high products of c_z cancel exactly at 2^161, −2^-29 and 2^-30
       lay below the 96-bit window, and c came out zero (a false
       ``KrlStWorldDegen``). A hit whose edges' high parts cancel in every
       component of c, with c near 2^142, failed the same way.
     - high
     - ``krl_fp_sop_sum`` rounds the exact sum of its products once, however
       far apart they lie (row 36).
     - The operator testbench (both triangles' products, and products at 14
       depths under a cancelling pair, each against the exact sum rounded to
       nearest even), ``range_extreme`` (``c_beyond_fp32``).
   * - 29
     - With the xf UVs, the major axis missed timing before placement
       (−169.7 ps).
     - medium
     - Operands that screening flushed enter the xf operators through an
       exponent-only conversion. Every operand of the image sum comes from a
       register of the unit, and the square and add of the length share one
       stage, so the latency stays the same.
     - ``make synth SYNTH_TOP=krl_major_axis`` (+282.5 ps).
   * - 30
     - p0 = (2^-100, 2^-46, 0), p1 = (2^45, 2^45, 0), p2 = (2^46, 2^46, 0):
       two negative products of c_z lay wholly below the window, the first
       sum was 2 units where the kept whole units were 4, and it lay outside
       the zero band, so c_z came out 0.25 instead of 0.5 with status OK.
     - high
     - ``krl_fp_sop_sum`` rounds the exact sum of its products once (row
       36), so no product is dropped and c_z comes out as its exact value,
       2^-1 − 2^-55, rounded once to 0.5.
     - The operator testbench (the thin triangles' c_z against the exact sum
       rounded to nearest even), the geometry testbench (the triangle as a
       hit and as UVs).
   * - 31
     - Two or more products that lost bits just below the window could pass
       a rounding midpoint together, and ``res_o`` was then one ulp off.
     - low
     - The case no longer arises. ``krl_fp_sop_sum`` keeps every bit of
       every product and rounds the exact sum once (row 36), so no products
       lose bits and the result is the nearest even value.
     - The operator testbench (the directed vector, and rounding ties that a
       product far below breaks, each against the exact sum rounded to
       nearest even).
   * - 32
     - ``krl_fp_mul`` returns −0 for +0 × −1, where a one-term sum gives
       +0, and ``krl_fp_two_diff`` returns −0 for −0 − (−0).
     - low
     - None. A zero operand adds nothing to any later sum, and no output
       or status reads the sign of these zeros.
     - Not covered by a test.
   * - 33
     - The range assertion ``xf_range_a`` of ``krl_fp_sop`` and
       ``krl_fp_mul`` sits in the cover bind modules, not at the end of the
       operators.
     - low
     - None. The binds are compiled into the top-level testbench and the
       geometry unit testbench, but not into the operator testbench.
     - The top-level tests and the geometry unit test.
   * - 34
     - The earliest-deadline pick lay on the path from the attribute done
       tag through the ready vector, the keys and the pick into the seen
       flags (−17.4 ps in ``make synth`` of the whole block, −24.2 ps with
       the intake alone).
     - medium
     - The intake passes the report head's readiness from registered bits,
       the slack rule is found for both report cases from registered keys,
       and the picked tag is marked seen from the pick register. The pick is
       the same cycle for cycle.
     - ``make synth SYNTH_TOP=krl_intake`` (+233.0 ps), formal/dispatch,
       the intake unit test.

Fill-class wait, exact sums and vertex weights
==============================================

Three later faults were shown by directed hits at the block's ports, and a
fourth lay in the first fix of row 35. Each changed the design as below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - Warps 24 to 31 each send one hit on an uncached texture, so that one
       100-cycle fill releases their eight heads together, and from cycle 40
       warps 0 to 23 offer a cached hit with a 60-cycle read every even
       cycle for 8,000 cycles. Some prompt head is always short of slack when
       the fill share falls due, so every share was given up, and 6 of the 8
       released heads were answered only after the stream ended, the last
       8,139 cycles after its acceptance. The wait grew with the stream.
     - high
     - The dispatcher counts the fill shares given up in a row. While fewer
       than 64 tags are in use, the intake skips one accept slot after 8 and
       after every further 32, so that one read latency later a pick slot
       comes free and the share is taken. After 64 with fewer than 64 tags in
       use, or after 2,048 in any case, the intake closes the hit port until
       no fill head is left. No fill pick is forced. Every hit is answered
       within 525,824 cycles of its latest event
       (*Krump-LOD interface*, section Latency), and the dispatch proof takes
       the intake's closed port as an assumption.
     - Top-level tests ``fill_stream`` (6,000 and 12,000 cycles of stream,
       the wait must not grow) and ``latency_stream`` (case B). The intake
       unit test's fill stream and bunched stream, the fill-wait assertion
       ``fill_wait_a`` and the dispatch proof.
   * - 36
     - p0 = (−2^127, −2^127, 0), p1 = (3, 2, 0), p2 = (2, 1, 0): the
       products of the high edge parts of c_z cancelled in the first window
       and those of high and low parts cancelled exactly in the second. The
       products of the low parts (3 and −4) lay below both windows and were
       dropped, so the hit returned status 1 (``KrlStWorldDegen``) instead of
       c = (0, 0, −1). The same pattern in the UV values returned status 2.
     - high
     - ``krl_fp_sop_sum`` is an exact accumulator. Every empty span of more
       than G bits between products is closed up to G bits, which changes
       neither the rounding nor the residual, so the sum is rounded once
       from its exact value however far apart the products lie. The window
       width parameter is gone.
     - The operator testbench (exact nearest-even check of every vector,
       vectors of several cancelling tiers, the (H, m) triangles). Top-level
       test ``cross_two_level``.
   * - 37
     - p0 lies about 1.7·10^19 from p1 and p2, which lie about 3,000 apart,
       so B1 = 9.18·10^35 and B1 + B2 = −1.44·10^20 (2^-52.5 of B1), and
       v0 = 9.2·10^21 carries that sum into the image. The weight of p0 was
       taken as −(B1 + B2) from high and low pairs good to about 2^-48 of
       their terms, so the axis came out (1.0, 0) for the exact
       (0.000158, 1.0).
     - medium
     - The position phase forms the weight of every vertex from the edge
       opposite it, and ``krl_major_axis`` sums the image from the UV
       differences to a pivot vertex with one rounding (*Krump-LOD design*,
       section Curvature and the major axis).
     - The geometry feature testbench (far-vertex triangles and the hit
       above as a directed case, all three weights). Top-level tests
       ``axis_weight_cancel`` and ``range_random``.
   * - 38
     - The first fix of row 35 forced the fill pick after 128 given-up
       shares. Where the memory bunches the records so that the R channel is
       busy in every slot, a skipped accept slot does not come back, and a
       cached hit at its warp's head could miss the latency limit by about 2
       cycles for each forced pick.
     - medium
     - No pick is forced. After 64 given-up shares the intake closes the hit
       port instead, so a prompt head under the latency limit never loses a
       slot that it needs.
     - The intake unit test's bunched stream (the port closes, every
       released head leaves within 396 cycles of its fill and every prompt
       pick within its slack), the closed-port assertion ``close_len_a``.
   * - 39
     - The pacing of row 35 and the close of row 38 act on a count of
       given-up shares alone. Under the target's own traffic (reads uniform
       over 50 to 200 cycles, one hit every two clocks, fills that release up
       to 31 heads at once) runs of up to 325 given-up shares are normal and
       end by themselves, so the port skipped and closed accept slots there
       and the rate fell to 0.489 hits per clock.
     - high
     - Pacing and the early close act only while fewer than 64 tags are in
       use, which at one hit every two clocks means a mean tag life under
       128 cycles, far below what the target's reads give. A close after
       2,048 given-up shares in a row bounds the wait in every case
       (*Krump-LOD interface*, section Latency).
     - Top-level test ``throughput_fills`` in both builds (0.5000 and no
       refused slot with a tag free), the intake unit test's three target
       streams, ``latency_stream`` and ``fill_stream`` (pacing still serves
       the released heads of short fixed reads).
   * - 40
     - The vertex weights were formed from s = d × g and c held to 48 bits.
       Where d projected runs along an edge, the weight of the opposite
       vertex cancels to 2^-41 to 2^-46 of its terms and kept a few bits, so
       the axis missed 2^-10 by up to 0.005 where float64 was within 2^-12.
     - high
     - s and c are held to 72 bits (``HasTail``), and a second-order sum per
       weight joins the axis group as a third word, so each weight is within
       2^-48 of itself plus 1.75·2^-70 of its terms. The axis group grows to
       315 bits (15 register files in the intake) and the image sum to 12
       terms. The schedule is unchanged.
     - Top-level test ``axis_edge`` (the failing hit and 288 drawn hits with
       a weight at 2^-36 to 2^-44 of its terms), the geometry feature bench's
       edge-direction family, the operator bench's tail checks.

Texture sampler
===============

The sampler's plan was reviewed in the same way. The throughput, quad FIFO depth, line count,
outstanding reads, R-channel load, latency and bank-conflict budgets held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Huge coordinates. On a 4096-wide repeat texture with u = 2^41, the
       texel position 2^53 − 1/2 blends texels 4095 and 0 half and half, but
       a double rounds it to 2^53 and reads texel 0 alone. At u = 2^50 the
       offsets of 16 probes vanish in a double.
     - high
     - The centre is reduced by the wrap mode exactly from the FP32 fields
       (u − ⌊u⌋, u mod 2 or u clamped) before it is scaled, and positions are
       fixed point (*Texture sampler interface*, section Filtering).
     - Top-level test ``corners`` (part ``huge coordinates``: ±2^24, ±2^41
       and ±2^100 in every wrap mode, isotropic and with 16 probes). The
       reference model's self-test (u = 2^41 on a 4096-wide texture).
   * - S2
     - A 16-probe footprint clamped to a one-level texture (lod 20.5,
       lod_minor 16.5) puts its outer probes millions of texels out. A step
       whose 2^0.5 factor is good to 2^-24 moves them by many sub-texel
       steps, so no floating-point bound holds.
     - high
     - The half step is fixed point from a 256-entry table of 2^(j/256) with
       every width and rounding stated, each probe's offset is an exact
       multiple of it, and each position is reduced modulo the wrap period
       before its low bits are kept. Every sample is bit-exact to the model.
     - Top-level test ``corners`` (parts ``16 probes on one level`` and
       ``level clamp``), ``random`` (anisotropic samples bit-exact). The
       reference model's self-test (the 4096 × 1 and 1 × 4096 cases).
   * - S3
     - With each coordinate rounded separately, one step of error in x and y
       together moves a bilinear value by about 2^-7.
     - medium
     - No position error remains after S2, and the target is bit-exact.
     - As S2.
   * - S4
     - Two slots that overlap in memory can put one line address in two tag
       banks, so a proof of one fresh copy per address fails. The bytes are
       equal, so nothing is corrupted.
     - medium
     - The property is one fresh copy per address and texel size in each
       bank, and the specification allows overlapping slots.
     - Top-level test ``overlap`` (two overlapping slots, also with
       different formats). Assertion in ``krl_smp_tags`` of one fresh copy
       per key and bank, on in every simulation.
   * - S5
     - After a fill error on a line, a later quad either hits the line while
       references remain and gets the error, or misses after it is freed and
       reads good data. The model cannot tell which.
     - medium
     - The specification allows both outcomes for a lookup after the error
       returns.
     - Top-level test ``errors`` (addresses poisoned for the whole run, and a
       transient error with either outcome accepted).
