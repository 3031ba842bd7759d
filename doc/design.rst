=================
Krump-LOD design
=================

This page walks through the microarchitecture of Krump-LOD for a colleague who
is about to work on it. The port-level contract is in the interface
specification, and this page does not repeat its rules.

The shape of the block
======================

A hit comes in from the traversal unit with everything that depends on the ray
and the triangle's positions. What it lacks is the attribute record (UVs and
vertex normals) and the texture descriptor, both in memory. The attribute read
takes 50 to 200 cycles, so we split the work in two phases around it:

* The position phase starts when the hit is accepted and runs while the read
  is outstanding. It forms the exact edges, the cross product c, the dot
  products c·c, c·d and d·d, the cone width w_hit and their logs, and writes
  them into the hit's row of the cone table.
* The attribute phase starts when the hit is dispatched, which is when its
  position phase, its attribute read and its descriptor lookup are all done.
  It forms the UV cross product and the texture size term, and the cone update
  sums the logs into λ.

The result goes into the hit's slot in the reorder buffer, which returns hits
to the texture unit in per-warp order.

::

               hit req ──►┌──────────────┐  record read ┌─────────────┐ attr AXI
   traversal              │ intake and   │─────────────►│ attribute   │◄──────► memory
   unit                   │ cone table   │◄── done ─────│ fetch       │
                          │ (128 tags)   │  lookup      ├─────────────┤ desc AXI
                          │              │─────────────►│ descriptor  │◄──────► memory
                          │  dispatch    │◄─ resolved ──│ cache (64)  │
                          └──┬───────▲───┘              └─────────────┘
                             │       │ position-phase results
                     ┌───────▼───────┴───┐      ┌────────────────┐
                     │ triangle geometry │◄────►│ special-       │
                     │ (both phases)     │      │ function unit  │
                     └───────┬───────────┘      └────────────────┘
                     ┌───────▼───────────┐
                     │ cone update,      │──► hit resp to the texture unit
                     │ reorder buffer    │
                     └───────────────────┘
            APB ──► registers ──► bias, clamps, n·d clamp, descriptor base, invalidate

The two-clock phase
===================

A single phase bit in ``krl_top`` toggles every clock from reset. Hits are
accepted only on even cycles and dispatched only on even cycles. Every
pipeline that serves one hit every two clocks time-shares its operators
between two operations of a hit, and selects the operation by the phase bit.
Because both phases always start on the same parity, two hits can never meet
in a shared stage, whatever cycle a read happens to return on. The cost is at
most one cycle of waiting at acceptance and at dispatch.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``krl_intake``
     - Screens the request, allocates a tag, sends the read, the lookup and
       the position phase, appends the tag to its warp's list, keeps the
       per-tag state and the cone table, and dispatches ready tags.
   * - ``krl_attr_fetch``
     - AXI read master for records, with per-ID in-order tracking and the
       record buffer.
   * - ``krl_desc_cache``
     - 64-entry fully associative descriptor cache with its own read master.
   * - ``krl_geom_pos``, ``krl_geom_attr``
     - The two geometry phases, built from the FP32 operators.
   * - ``krl_sfu``
     - log2 (and later reciprocal and reciprocal square root) lanes on a
       fixed latency.
   * - ``krl_cone_update``
     - Status priority, λ sum, clamp and rounding, outgoing cone.
   * - ``krl_rob``
     - Warp lists, result RAM and retirement in per-warp order.
   * - ``krl_regs``
     - APB4 registers.
   * - ``krl_ram_1r1w``
     - RAM wrapper, mapped to the ASAP7 register-file macros above 4,096
       bits and to flops below.
