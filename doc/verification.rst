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
     - Reset in mid-traffic, then a hit and an APB access in the first cycle
       after reset.
   * - ``latency``
     - Response time beyond the read latency for descriptor hits.
   * - ``throughput``, ``throughput_burst``
     - Sustained hit rate with interleaved warps and with back-to-back lanes
       of one warp.

Unit testbenches
================

.. list-table:: Unit testbenches (``dv/unit/``)
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it checks
   * - ``intake``
     - Screening, tag allocation and free, the ready rule with events in any
       order, the dispatcher's priority and its wait bounds.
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
     - A ready warp head is dispatched within 2 × num_tags cycles (16 at 8
       tags), one head pick per other tag. The cover run reaches 16, so the
       bound is exact.
     - Full proof (PDR)
   * - Descriptor cache
     - Each entry's pin count equals the tags pinned on it, no pinned or
       pending entry is allocated, at most one live entry per texture, every
       lookup is answered exactly once and every waiter sits on a pending
       entry whose fill is queued or in flight.
     - Full proof (k-induction, depth 8)
   * - Warp lists
     - Picks follow per-warp append order, each appended tag is picked once
       and only after its result, and a finished oldest tag is picked within
       one cycle while picks are enabled.
     - Bounded, depth 9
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
reorder buffer, warp list and attribute fetch properties did not close by
induction or PDR in the time we gave them, because their invariants involve
the linked lists and the queue RAM contents.

The two equivalent mutants are handled in ``formal/eqy/run.sh``, which
applies the row to a copy under ``build/`` and runs eqy against the product.
M26 is proved equivalent. M30 stays waived by argument, because eqy leaves it
undecided.

Deliberate test bugs
====================

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the tree
and runs the row's test, which must fail. The rows are one-line faults drawn
by ``scripts/draw_mutants.py`` with ``shuf`` over the units' lines, each with
an operator from a fixed list. They are deliberate test bugs and never touch
the product. Rows are only ever added.
