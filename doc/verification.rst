=====================
Krump-LOD verification
=====================

We check the block at two levels. The hardest units have testbenches of their
own, with expected values from a model written in the testbench. The whole
block runs under a top-level testbench whose expected values come from one
transaction-level reference model in float64 (``real``) arithmetic, written
from the interface specification without reading the RTL. Every run has the
RTL's concurrent assertions on and starts from random flop values
(``+verilator+rand+reset+2``).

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
every response. A cycle watchdog fails a run that stops making progress.

At every release of reset the testbench checks the reset rule. Every ready
and ``ARVALID`` toward a requester or the memory, and both ``RREADY``
outputs, must be low while ``rst_ni`` is low and in the first cycle after it
rises, and ``pready_o``, both ``RREADY`` outputs and, with the gate,
``query_ready_o`` must be high from the second cycle. In the reset tests a
hit presented in the first cycle must be accepted in cycle 2 and a query in
cycle 1.

.. list-table:: Top-level tests (``dv/tests.list``)
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``smoke``
     - A few hits of one warp, no stalls.
   * - ``random``
     - Random triangles with texture-unit stalls.
   * - ``plane``, ``mirror``
     - The textured plane and the concave mirror scenes.
   * - ``warp_burst``
     - The 32 lanes of one warp back to back.
   * - ``errors``
     - SLVERR and DECERR on either record beat and on descriptor fills, and
       the directed numeric cases (NaN, infinity, denormal and zero inputs,
       thin triangles, grazing hits, zero areas, cones at and past their
       focus).
   * - ``backpressure``
     - Long texture-unit stalls, so that the tags run out and the hit port
       stops.
   * - ``axi_stress``
     - Memory stalls, reordering and ARREADY held low.
   * - ``accuracy``
     - 100,000 random hits, reporting the fraction of λ within 1/64 and the
       worst error, and printing every miss.
   * - ``monotonic``
     - Groups of hits with identical geometry and growing |w|. λ must never
       fall as |w_hit| grows.
   * - ``registers``
     - Reset values, read and write, strobes, unmapped and write-only
       accesses, and the effect of the λ registers on later hits.
   * - ``desc_races``
     - A second lookup of a missing texture at every offset against a fill,
       failing fills with merged waiters, and 80 textures cycling through the
       64 entries.
   * - ``reset``
     - Reset with a response stalled and reads outstanding on both ports,
       then a hit and an APB access presented in the first cycle after reset.
       The hit must be accepted in cycle 2, and an APB access whose access
       phase falls in the first cycle sees one wait state.
   * - ``reset_fill``
     - Reset while hits wait merged on a pending descriptor fill. The
       descriptors change while reset is asserted, so hits of the same
       texture after reset must fetch again and see the new contents.
   * - ``reset_apb``
     - Reset in the setup phase and in the access phase of a write to each
       writable register, under traffic. Every register must read its reset
       value afterwards, starting with a read in the first cycle.
   * - ``desc_base_change``
     - The 48-bit descriptor base changed by two writes, in either order,
       under traffic. Hits accepted after the second write must see the new
       table, and hits between the writes the intermediate or the new one.
   * - ``latency``
     - Response time beyond the read latency for descriptor hits, one hit at
       a time. The warm-up fetches every texture the test uses. Only hits
       that the limit covers are measured: descriptor filled before the
       accept, no older hit of the warp unanswered and the texture unit ready
       until the response, as the ports show them. The others are counted by
       reason, and at least half the hits must be measured. Hits accepted one
       at a time with at most 8 unanswered must also take the next AXI ID in
       turn, which checks the tag allocation order.
   * - ``latency_warps``
     - The same limit and checks with 4, 12 and 32 warps each holding one
       descriptor hit, so that every hit is at its warp's head while others
       compete for dispatch.
   * - ``throughput``, ``throughput_burst``
     - Sustained hit rate with interleaved warps and with back-to-back lanes
       of one warp. Each run also prints the even cycles without an accept by
       cause, the average tag occupancy and the mean tag life stage by stage.
   * - ``cover``
     - Directed stimulus for cover points the other tests miss: infinities of
       both signs and zeros on every hit field, every FP32 class on every
       query field, octahedral codes of -32768, extents whose product rounds
       up a binade, descriptor base writes while lookups allocate, more
       missing textures than entries, and attribute reads on all 128 tags.

Unit testbenches
================

.. list-table:: Unit testbenches (``dv/unit/``)
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it checks
   * - ``intake``
     - Screening, tag allocation and free, the ready rule with events in any
       order, and every dispatch against a model of the head queue.
   * - ``attr_fetch``
     - The AXI master against a slave with reordering, interleaving, stalls
       and errors, every record read back, and the RAM wrapper in both forms.
   * - ``desc_cache``
     - Every race of the design review's first finding, fill errors with
       merged waiters, invalidates and base writes at every offset, and random
       traffic over small and large texture sets.
   * - ``geom``
     - The exact operators bit for bit against float64 rounding, and both
       geometry phases on random and sliver triangles.
   * - ``sfu``
     - log2, reciprocal and reciprocal square root over every mantissa of a
       binade and random operands, log2 ordering across binade edges, and the
       cone update against a model of its rules.
   * - ``rob``
     - Per-warp order, exactly-once delivery, one response per clock, the
       latency from a head's result to its response, and the same-cycle
       append and retire case.
   * - ``regs``
     - Random APB traffic against a register model.
   * - ``lod_gate``
     - Random queries against a float64 model with the 2^-14 margin rule,
       every special case, writes under traffic and the fixed latency.
   * - ``ref_model``
     - The reference model itself, on hand-computed cases.

Coverage
=

We measure line and branch coverage of the RTL with Verilator
(``--coverage-line``) and count the cover points with ``--coverage-user``. A
line counts as covered when any coverage point on it ran, and the branches
are the arms of ``if``, ``else``, ``case`` and ``?:``. Every file of
``rtl/krl.f`` belongs to one unit of the table below, and the target is 90%
of the lines and 90% of the branches of every unit, over the unit and
top-level tests of the default and the minimal build. The two builds
elaborate both sides of every feature switch, because the default build has
every feature and the minimal build none. Code that no build elaborates has
no coverage points, so it is not counted at all.

The cover points are SVA ``cover property`` statements in bind modules under
``dv/cover/``, one module per unit. ``dv/cover/krl_cover_binds.sv`` binds them
into the RTL, so the RTL carries none of them, and every top-level build
reads them through ``dv/cover/krl_cover.f``. That list also holds
``dv/cover/krl_cover.vlt``, which turns coverage off in the testbench files.
The testbench's one large initial block otherwise dominates the compile
time of an instrumented build. Every cover point must be hit at least once.

Exclusions
----------

``dv/coverage_exclusions.tsv`` lists the code that is not counted, each
entry with its reason. Where possible a line is named by a pattern on its
source text, so the entry follows later edits. There are four kinds:

* files with no procedural code, which carry no coverage points at all
  (``krl_pkg``, whose functions are called from continuous assignments, the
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
counted per RTL file, after the exclusions. Over all files, 100% of 981
lines and 99.3% of 954 branches were covered.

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
     - 10
     - 100.0%
     - 15
     - 100.0%
   * - ``rtl/krl_lowest_set.sv``
     - 4
     - 100.0%
     - 2
     - 100.0%
   * - ``rtl/krl_rr_pick.sv``
     - 3
     - 100.0%
     - 2
     - 100.0%
   * - ``rtl/krl_screen.sv``
     - 14
     - 100.0%
     - 6
     - 100.0%
   * - ``rtl/krl_tag_alloc.sv``
     - 17
     - 100.0%
     - 18
     - 100.0%
   * - ``rtl/krl_dispatch.sv``
     - 37
     - 100.0%
     - 46
     - 97.8%
   * - ``rtl/krl_intake.sv``
     - 15
     - 100.0%
     - 16
     - 100.0%
   * - ``rtl/krl_attr_fetch.sv``
     - 35
     - 100.0%
     - 41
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
     - 29
     - 100.0%
     - 18
     - 100.0%
   * - ``rtl/krl_fp_mul.sv``
     - 9
     - 100.0%
     - 8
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
     - 47
     - 100.0%
     - 50
     - 100.0%
   * - ``rtl/krl_rob.sv``
     - 16
     - 100.0%
     - 18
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

The counts below were taken on instrumented top-level builds of the default
and minimal configurations before ``make coverage`` existed, and are the sum
over both builds. The tests named are those with the most hits. ``make
coverage`` checks on every run that each point is hit at least once.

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

Formal proofs
=============

``make formal`` runs SymbiYosys on one harness per unit in ``formal/``, at the
small sizes of ``krl_formal_pkg`` (8 tags, 2 warps, 2 AXI IDs, 4 descriptor
entries). Yosys reads only single-expression
assertions, so each harness keeps its own shadow state and constrains the
unit's inputs to the rules that its neighbours follow. The same properties are
written as concurrent assertions at the end of the RTL modules, where every
simulation checks them at full size. Each proof also has a cover run that
reaches its interesting states, so that the constraints are not vacuous.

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
       head, so it never has more bits set than there are warps. The harness
       states the lists' invariants (each listed tag's link, place in its warp
       and done flag, and each warp's head, second and tail) so that the
       induction closes. The cover run reaches both warps' bounds and a hint
       with one bit per warp during a refill.
     - Full proof (k-induction, depth 2, Bitwuzla)
   * - Reorder buffer
     - Responses leave in per-warp order, once per appended hit, with that
       hit's result, and a finished oldest hit leaves within 6 cycles while
       the texture unit is ready.
     - Bounded, depth 10
   * - Attribute fetch
     - Every request is issued once on the ID of its tag, record ready comes
       once per read, in order per ID and with the error of either beat, and
       no request is lost before AR.
     - Bounded, depth 12

Note that the bounded proofs cover only traces up to their depth. The
reorder buffer and attribute fetch properties did not close by induction or
PDR in the time we gave them, because their invariants involve the linked
lists and the queue RAM contents. The warp lists closed once their harness
stated the invariant of every list link, but only Bitwuzla finishes that
induction step in reasonable time (Yices had not finished after ten minutes).

The equivalent mutant M26 is handled in ``formal/eqy/run.sh``, which applies
the row to a copy under ``build/`` and runs eqy against the product, and it is
proved equivalent.

Deliberate test bugs
====================

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the tree
and runs the row's test, which must fail. The rows are one-line faults drawn
by ``scripts/draw_mutants.py`` with ``shuf`` over the units' lines, each with
an operator from a fixed list. They are deliberate test bugs and never touch
the product. Rows are only added, and a row leaves the table only when its
line is gone or it no longer builds. M03 left when the attribute read moved
into the accept cycle, and M31 was drawn in its place with the same script.
