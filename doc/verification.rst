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
       a time.
   * - ``latency_warps``
     - The same limit with 4, 12 and 32 warps each holding one descriptor
       hit, so that every hit is at its warp's head while others compete
       for dispatch.
   * - ``throughput``, ``throughput_burst``
     - Sustained hit rate with interleaved warps and with back-to-back lanes
       of one warp. Each run also prints the even cycles without an accept by
       cause, the average tag occupancy and the mean tag life stage by stage.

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

Deliberate test bugs
====================

``make mutants`` applies each row of ``dv/mutants.tsv`` to a copy of the tree
and runs the row's test, which must fail. The rows are one-line faults drawn
by ``scripts/draw_mutants.py`` with ``shuf`` over the units' lines, each with
an operator from a fixed list. They are deliberate test bugs and never touch
the product. Rows are only ever added.
