=============================
Texture sampler verification
=============================

The sampler is checked like Krump-LOD, at two levels. The tags, the fill
unit, the data unit, the probe generator with the address unit, and the
filter have testbenches of their own, with expected values computed in the
testbench from the rules of *Texture sampler design*. The whole sampler runs
under a top-level testbench whose expected values come from one
transaction-level reference model, written from *Texture sampler interface*
without reading the RTL. A system testbench chains Krump-LOD and the sampler.
Every run has the RTL's assertions on and starts from random flop values.

Reference model
===============

``krl_smp_model_pkg`` computes each sample from the definitions of the
interface: the probe count and level, the half steps from the table of
2^(j/256), the centre reduced from the FP32 fields, the positions and their
wrap, the texels read from the memory model by the memory layout, and the
exact sum A. Fixed-point quantities are 64-bit integers and the final
rounding of A / (2^24 · N · C) to FP32 is done explicitly, because a double
cannot hold every position. The two tables are computed from their formulas
with ``real`` arithmetic and never copied from the RTL. A sample is expected
with ``KrlSmpStFetch`` and zero channels if any line it reads answers with
SLVERR or DECERR. The model's self-test (unit ``smp_ref_model``) checks
hand-worked cases: the examples of the interface, every wrap mode at both
edges, a 16-probe footprint clamped to one level, coordinates of ±2^24,
±2^41 and ±2^100, and 20,000 roundings against 128-bit integer arithmetic.

Top-level testbench
===================

The testbench (``dv/smp_tb``) has a requester that holds each request until
it is taken, a response side that stalls at random, an APB driver, the AXI
memory model of Krump-LOD's testbench (random latency, reordering across IDs,
interleaved beats, stalls and error responses) and a scoreboard that checks
every response in order, exactly once and bit for bit against the model. The
testbench keeps its own copy of the slot table, updated when a slot write
completes, and checks each sample with the slot fields of its acceptance.
Port assertions check valid and ready stability and that no response comes
without a request. A test with no progress for 500 cycles fails.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - What it drives and checks
   * - ``smoke``
     - A few samples on one texture.
   * - ``random``
     - Random samples over random slots, formats, sizes from 1 to 4096 per
       side, wrap modes, mip filters and anisotropies, isotropic and
       anisotropic, with coordinates up to huge and negative values.
   * - ``plane``
     - A textured plane scanned in screen order, with footprints from
       Krump-LOD's formulas, so most lookups hit.
   * - ``corners``
     - One named part per corner case: level clamp at both ends, 16 probes on
       one level, 1 × 1 and non-square textures, every wrap mode at every
       edge, the border and a border-only sample (no read), N capped by the
       anisotropy, lod below lod_minor, huge coordinates, textures that wrap
       the address space, NaN and infinity, and a disabled slot.
   * - ``errors``
     - Addresses poisoned with SLVERR or DECERR for the whole run, and a
       transient error with either outcome accepted for a later lookup.
   * - ``invalidate``
     - Memory rewritten and invalidated while quads that reference pending
       lines are queued. Samples accepted after the write must see new data.
   * - ``overlap``
     - Two slots that overlap in memory, also with formats of different
       texel sizes.
   * - ``backpressure``
     - The response side held until the quad FIFO is full, then released.
   * - ``set_full``
     - Samples whose lines map to one set, so that every way is referenced
       and quads wait to allocate.
   * - ``registers``
     - Every register: reset values, readback, limits on write, strobes,
       unmapped and misaligned addresses, STATUS set and clear, and the
       counters against the model's totals.
   * - ``reset``
     - Reset in mid-traffic, then a request and an APB access in the first
       cycle after reset. Nothing is lost and nothing stale is returned.
   * - ``latency``
     - Isotropic samples whose lines are cached, response ready high. The
       worst latency must be 40 cycles or less.
   * - ``throughput``
     - Bilinear, trilinear and 4-probe samples scanned over a 256 × 256 RGBA8
       texture in grids of 64 × 40, with read latency uniform over 50 to 200
       cycles. Each kind is scanned near the rows (0.3 rad) at steps of 0.5
       and 1.3 texels, and along both diagonals (45 and 135 degrees) at 1.3
       texels. Every phase must keep 90% or more of line lookups hitting,
       since it does not measure the target otherwise. The quad rate is
       taken from the 17th accept to the last one and must be 0.998 per
       clock or more. A sampler that never loses a clock can measure
       slightly under 1 there, because the window's ends can differ by the
       five samples that the probe generator holds, out of 2,543.

The system testbench (``dv/smp_tb/krl_sys_tb.sv``) sends the hits of
Krump-LOD's textured-plane scene to ``krl_top``, turns every response with
status OK into a sample request with the hit's UV and the response's
footprint, and checks each sample against the model given that footprint.
Both blocks read one memory model through their own AXI ports, and the
sampler's cache is invalidated under traffic. At the end the sampler's
counters must equal the model's totals.

Unit testbenches
================

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - What it drives and checks
   * - ``smp_tags``
     - Random quads over a small pool of lines, releases in FIFO order, fill
       errors, invalidates and backpressure, in the default build, a
       full-size one of eight sets of four ways, and two small ones. Every entry's line slots are checked against a model of
       which key each slot holds, and the counts must return to zero.
   * - ``smp_fill``
     - Random line requests on the four bank queues against an AXI slave with
       random latency, reordering, interleaving and errors. Every line is
       read once at its address, per-ID order holds, every beat lands in the
       right bank rows for each texel size, and at most ``max_reads`` reads
       are outstanding.
   * - ``smp_data``
     - Quads against random fills and credits: the head waits for its lines,
       texels come from the right bank and entry, references are released
       once, and one quad per clock leaves when lines are present.
   * - ``smp_probe``
     - The probe generator and address unit together, against the
       interface's formulas in 64-bit arithmetic: quad order, weights,
       steps, positions, texels, lines and banks, latencies, random
       backpressure, slot rewrites and reset in mid-traffic.
   * - ``smp_filter``
     - Random quads of every format and probe count, the extreme sums, all
       border and all 255, against an independent rounding, with backpressure
       and reset.
   * - ``smp_regs_header``
     - The C header ``sw/krl_smp_regs.h`` against the register block.
   * - ``smp_ref_model``
     - The reference model's self-test.

Formal proofs
=============

``make formal`` proves the tags, the fill unit and the quad FIFO of the data
unit with SymbiYosys, at the small configuration ``KrlSmpCfgFormal`` of
``formal/krl_smp_formal_pkg.sv``: 16 lines in four tag banks of two sets of
two ways, 4 read IDs, 8 reads outstanding, a quad FIFO of 4 and 2 response
slots. Each harness drives the unit alone, keeps shadow state of what it has
seen at the unit's ports and constrains the inputs to the rules of the
neighbouring units. Every proof is complete (k-induction at depth 2, Bitwuzla)
and each has a cover run that shows its constraints are not vacuous.

.. list-table:: Sampler proofs (``make formal``)
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Properties
     - Kind
   * - Tags
     - No line that a queued quad references is allocated again. At most one
       fresh copy of a key (line address and texel size) exists in each tag
       bank. Each line's reference count equals the references of the quads
       in the quad FIFO, one per line of each quad, taken when the quad
       enters and dropped a clock after its release. Quads enter the FIFO in
       order with their own fields, every allocation comes with its quad and
       sits in its own bank and in the set of its address, and every line
       that is not allocated is a hit on a fresh line of the quad's key.
     - Full proof (k-induction, depth 2)
   * - Fill unit
     - Every read carries a waiting line once, on the ID of its slot, with a
       two-beat INCR burst, and at most ``max_reads`` are outstanding. Every
       beat is written to the line and half of the read that it answers, in
       AR order per ID with beats of different IDs interleaved, and the last
       beat reports that line done with the error of either beat.
     - Full proof (k-induction, depth 2)
   * - Quad FIFO
     - Quads reach the filter in push order, each exactly once, with their
       own fields, and a quad's status changes only from OK to a fetch error.
       Each quad releases the lines of its own entry a clock before it
       reaches the filter, and no release comes without a quad. The FIFO is
       full only when it holds ``quad_depth`` quads, and every quad pushed
       is held in exactly one place until it leaves. The oldest quad reaches
       the filter within 2 cycles once every line it reads has been present
       for a clock and, if it ends its sample, a response slot is free. The
       cover run reaches this bound, so it is exact.
     - Full proof (k-induction, depth 2)

The harnesses stand in for the neighbours as follows. The tags harness has a
quad FIFO of its own that releases its head's lines a clock after a pop, pops
only when none of the head's lines has a fill pending, and reports a fill
done (with or without an error) only for a pending line. Its quads are free,
with any line address, texel size and line mask. The fill harness requests
only lines that are not in flight, and its line address names the line slot,
so that AR shows which line it reads. Its AXI slave answers only reads that
are outstanding, keeps the two beats of one ID in AR order and may
interleave IDs and stall at will. The quad FIFO harness allocates a line only
together with a quad that takes it, and only a line that no queued quad holds
and whose fill has ended. It ends only fills that are pending and returns a
credit only for a last quad that has reached the filter.

The induction needs state that the ports do not show, so the harnesses read
these registers by hierarchical name: the line state, the three quad stages,
the set registers, the release register and the acting stage's compare
result of ``krl_smp_tags``; the bank queues, the AR register, the per-ID
FIFOs, the beat register and the read count of ``krl_smp_fill``; and the
quad RAM rows, pointers and count, the staged entry, the head, the read
stage, the held count, the present bits, the registered line done and the
credit count of ``krl_smp_data``. The properties themselves are
stated at the ports, except the reference counts of the tags.

The cover runs reach a set with every way referenced while a quad waits, a
hit on a line whose fill is pending, a stale and a fresh copy of one key in
one bank, an invalidate while queued quads reference pending lines, and a
full quad FIFO in the tags harness; beats of two IDs interleaved, the read
limit reached, an ID with all its line slots in flight, a full bank queue
and an error on the first beat of a line in the fill harness; and a full
FIFO while quads leave, a full FIFO behind a pending line, a full FIFO
waiting for credits, a fetch error and an oldest quad that waits the whole
progress bound in the quad FIFO harness.

Yosys reads only single-expression assertions, so each property is written
a second time as concurrent assertions in checker modules, which every
simulation runs at full size. ``krl_smp_tags_sva``, ``krl_smp_fill_sva`` and
``krl_smp_data_sva`` in ``dv/smp_tb`` are bound into every instance of their
unit by one ``bind`` line at the end of each file, and are compiled into the
top-level testbench and into the unit testbench of their unit. The tags
checker reads the reference counts by name, and the others read only ports.
In simulation the neighbours' rules that the properties rest on are checked
too: releases drop references that are held, beats answer outstanding reads
and credits follow last quads. Three checks differ from the proofs.
The tags checker tests the one-fresh-copy rule at each allocation, because a
second fresh copy can only come from one, and the fill checker knows a read
by its ID and address, because overlapping slots can put one address in two
tag banks. The data unit checker also accepts a credit in the cycle in which
the last quad of its sample reaches the filter, as the unit testbench returns
it.

The tags and fill proofs do not show progress. That quads enter the FIFO and
that fills end is checked by the drain at the end of every unit and
top-level test. The fill unit's texel permutation and the fetch error status
are checked by the unit and top-level tests only.

Coverage
========

``make coverage`` checks the sampler's RTL with the rule that it applies to
Krump-LOD. It reads the instrumented data that ``make test`` leaves from the
sampler's unit testbenches and its top-level tests, merges it with
Krump-LOD's, and gives each file of ``rtl/krl_smp.f`` that is the sampler's
own (``rtl/krl_smp_*.sv``) one verdict: at least 90% of its lines and 90% of
its branches. The leaf modules that the sampler shares with Krump-LOD
(``krl_fifo``, the RAM wrappers, ``krl_rr_pick``, ``krl_lowest_set``,
``krl_fp_lzc``) are counted once, among Krump-LOD's files, over the data of
both blocks. The system test is not instrumented and adds nothing.

The two generated tables, ``krl_smp_exp_table`` and ``krl_smp_srgb_table``,
are counted like any other file, as Krump-LOD's generated ``krl_sfu_table``
is. Each of their 256 case arms is a line and a branch, so the tests have to
reach every entry of both tables, and they do.

Cover points
------------

The 56 cover points are SVA ``cover property`` statements in four bind
modules under ``dv/cover/``, bound into the probe generator, the address unit,
the tags and the top by ``krl_smp_cover_binds.sv``. The sampler's top-level
build reads them through ``dv/cover/krl_smp_cover.f``, whose
``krl_smp_cover.vlt`` turns coverage off in the testbench files, and the unit
testbenches do not bind them. Every point must be hit at least once.

Each point is qualified by the valid of the stage that it watches, so only
real operations count: a sample that leaves a probe-generator stage with
status OK, a quad in the address unit's wrap stage as the pipeline moves, the
quad in the tags' acting stage, a quad pushed into the quad FIFO or read at
its head, texels sent to the filter, an accepted R beat or response. A quad
meets the low edge of an axis when x0 = −1 before the wrap and the high edge
when x0 = W_l − 1, so that its two texels on that axis straddle the edge.
A probe off the centre with a step of 2^15 texels or more is far beyond any
level, and the axis keeps only its direction. Such probes are counted apart
(``far_u_c`` and ``far_v_c``) and never as an edge.

.. csv-table:: Cover points and their hits over the sampler's top-level tests (``make coverage``)
   :header: "Module", "Point", "What it counts", "Hits"
   :widths: 18, 26, 44, 12

   "``krl_smp_probe_cover``", "``probes_1_c`` to ``probes_16_c``", "Samples of 1, 2, 4, 8 and 16 probes", "24,027, 6,105, 11,174, 3,063, 1,337"
   "", "``probes_capped_c``", "A probe count cut to the slot's maximum anisotropy", "6,135"
   "", "``lod_below_minor_c``", "lod below lod_minor", "2,360"
   "", "``coord_huge_c``", "u or v of magnitude 2^25 or more, beyond the window that forms the centre", "3,742"
   "", "``level_clamp_low_c``", "Probe level clamped to level 0", "17,522"
   "", "``level_clamp_high_c``", "Probe level clamped to the last level", "6,463"
   "", "``level_clamp_one_level_c``", "16 probes clamped on a one-level texture", "192"
   "``krl_smp_addr_cover``", "``u_repeat_low_c`` to ``u_border_high_c``", "Each wrap mode at the low and the high edge of u (repeat, mirror, edge, border)", "4,572, 2,922, 2,115, 1,723, 1,883, 1,505, 2,261, 1,921"
   "", "``v_repeat_low_c`` to ``v_border_high_c``", "The same for v", "3,555, 4,202, 2,434, 1,850, 1,616, 1,212, 4,185, 3,247"
   "", "``far_u_c``, ``far_v_c``", "Far probes on u and on v", "1,920, 1,174"
   "``krl_smp_tags_cover``", "``set_all_referenced_c``", "A miss whose set has every way referenced (cycles held)", "185,212"
   "", "``stale_key_miss_c``", "A miss on a key that a stale line still holds", "2,778"
   "", "``fill_queue_full_c``", "A miss held by its full fill queue", "364"
   "", "``quad_fifo_full_c``", "A quad held only by a full quad FIFO", "5,391"
   "", "``four_misses_c``", "A quad that misses in all four tag banks", "473"
   "``krl_smp_top_cover``", "``pending_hit_c``", "A hit on a line whose fill is outstanding", "39,167"
   "", "``invalidate_queued_c``", "Invalidate with quads in the quad FIFO", "8"
   "", "``invalidate_head_pending_c``", "Invalidate while the head quad waits for a pending line", "6"
   "", "``read_slverr_c``, ``read_decerr_c``", "R beats with SLVERR and with DECERR", "200, 74"
   "", "``line_failed_c``", "A line fill that ends with an error", "262"
   "", "``failed_line_read_c``", "A quad that reads a failed line", "1,070"
   "", "``failed_line_read_again_c``", "A second quad that reads the same failed line", "808"
   "", "``format_r8_c`` to ``format_srgba8_c``", "Quads with texels read, per format (R8, RG8, RGBA8, sRGB)", "6,875, 10,590, 91,307, 24,587"
   "", "``border_only_c``", "A quad of a sample in range whose texels are all border", "30,753"
   "", "``status_ok_c`` to ``status_fetch_c``", "Responses with status OK, coordinate, slot and fetch error", "44,635, 313, 330, 557"
   "", "``request_held_c``", "A request held off by the sampler", "296,781"
   "", "``response_stalled_queue_full_c``", "A stalled response with the output queue full", "19,059"
   "", "``head_waits_for_credit_c``", "A ready last quad held for a response credit", "19,652"
   "", "``ar_stalled_c``", "AR held by the memory", "1,117"
   "", "``reads_at_max_c``", "A line read held at ``max_reads`` outstanding", "1,122"

Exclusions
----------

Two rows of ``dv/coverage_exclusions.tsv`` are the sampler's. The package
``krl_smp_pkg`` holds types, constants and functions, and Verilator places no
line or branch points in package functions, so the file has no data. The
function ``beat_byte`` of ``krl_smp_fill`` builds the texel map of the bank
writes at elaboration and never runs in simulation, so its lines are not
counted.

Results
-------

With ``make coverage`` over the sampler's unit testbenches and top-level
tests, after the exclusions, 99.6% of 956 lines and 99.3% of 959 branches
were covered, every file passes, and all 56 cover points were hit, each of
them by the top-level tests alone. Over both blocks the same run counts
1,945 lines (99.8%), 1,917 branches (99.3%) and 191 cover points, all hit.

.. table:: Sampler files (``make coverage``)

   =============================  =====  ======  ========  ========
   File                           Lines  Line %  Branches  Branch %
   =============================  =====  ======  ========  ========
   ``rtl/krl_smp_exp_table.sv``   257    100.0   256       100.0
   ``rtl/krl_smp_srgb_table.sv``  257    100.0   256       100.0
   ``rtl/krl_smp_regs.sv``        64     100.0   63        98.4
   ``rtl/krl_smp_probe.sv``       63     93.7    73        93.2
   ``rtl/krl_smp_axis.sv``        21     100.0   30        100.0
   ``rtl/krl_smp_level.sv``       15     100.0   20        100.0
   ``rtl/krl_smp_addr.sv``        35     100.0   39        100.0
   ``rtl/krl_smp_tags.sv``        69     100.0   51        98.0
   ``rtl/krl_smp_fill.sv``        30     100.0   31        100.0
   ``rtl/krl_smp_data.sv``        62     100.0   67        100.0
   ``rtl/krl_smp_decode.sv``      7      100.0   6         100.0
   ``rtl/krl_smp_blend.sv``       8      100.0   8         100.0
   ``rtl/krl_smp_round.sv``       32     100.0   22        100.0
   ``rtl/krl_smp_filter.sv``      34     100.0   35        100.0
   ``rtl/krl_smp_top.sv``         2      100.0   2         100.0
   =============================  =====  ======  ========  ========

Four lines and seven branch arms stay open, in three places. Five arms of
``center_reduce`` in ``krl_smp_probe`` (repeat, mirror, the clamp-mode arm
and its two clamps) and the single-set arm of ``set_index`` in
``krl_smp_tags`` each end in a function's ``return``, and Verilator 5.052
places the counter of such an arm after the return, so it never counts. A
small example with the same shape confirms it. The arms are taken: every
wrap mode reaches its edge cover points, and in the single-set build of the
tags unit testbench ``set_index`` ran 20 times with neither arm counted. As
for Krump-LOD, we leave these reachable lines in the figures instead of
excluding them. The last open arm is the saturation of the register block's
32-bit counters, which needs 2^32 events between two clears, so no test
reaches it and the saturation that the interface specifies is not checked in
simulation.

Mutants
=======

The sampler's 30 mutants are rows of the one mutant table of the
repository (``dv/mutants.tsv``), drawn by ``scripts/draw_mutants.py`` across
its units, half in control logic. They are deliberate test bugs, each
applied to a copy of the tree by ``make mutants`` and run against the test
that the table names, which must fail. The row drawn first for the fill
unit's texel map (M40) stopped at elaboration and left the table, and M62
was drawn in its place.

.. csv-table::
   :header: "Unit", "Rows", "Test", "Outcome"
   :widths: 14, 22, 28, 36

   "Tags", "M32 to M37", "``smp_tags`` unit test", "M33 to M37 killed, M32 proved equivalent"
   "Fill unit", "M38, M39, M41, M62", "``smp_fill`` unit test", "killed"
   "Data unit", "M42 to M45", "``smp_data`` unit test", "killed"
   "Probe generator", "M46 to M49", "``smp_probe`` unit test", "killed"
   "Address unit", "M50 to M53", "``smp_probe`` unit test (M50 to M52), top-level ``smoke`` (M53, which stalls the address unit and trips the testbench's watchdog)", "killed"
   "Filter", "M54 to M58", "``smp_filter`` unit test", "M54 to M56 and M58 killed, M57 proved equivalent"
   "Register block", "M59 to M61", "top-level ``registers``", "M59 and M60 killed, M61 proved equivalent"

Three survivors are equivalent to the product, one more than the two that
may be waived. M32 narrows a cast of a one-bit line valid before a sum that
widens it again. M57 loads the filter's sample registers on every valid
term and on a stale last marker, not only on a valid last term, and nothing
reads them before a valid last term loads them again. M61 limits a size of
exactly 12 to 12. ``make formal`` proves all three with Yosys's equivalence
passes in ``formal/equiv/run.sh``, which applies each row to a copy by the
mutant runner's own rule. ``equiv_make`` pairs the signals of product and
mutant by name, ``equiv_struct`` merges the cells that are alike in both
and pairs them too, and ``equiv_simple`` proves every pair equal from the
cycles before it, with the pairs of those cycles taken as equal. The proof
therefore holds for the two started from one register state, from the
cycle given by its depth on. In the cycles before, the unpaired registers
of M57 still hold that common state. The table gives each proof's depth and
its wall time in ``formal/equiv/run.sh``, which runs the proofs side by side
(119 s for all four with M26, user CPU 145 s). The machine was shared with
three layout runs and a CI run.

.. csv-table::
   :header: "Mutant", "Unit", "Depth", "Leaves cut out", "Wall time"
   :widths: 10, 18, 8, 40, 14

   "M32", "``krl_smp_tags``", "1", "``krl_lowest_set``, ``krl_rr_pick``", "117 s"
   "M57", "``krl_smp_filter``", "2", "``krl_smp_decode``, ``krl_smp_blend``", "73 s"
   "M61", "``krl_smp_regs``", "1", "none", "38 s"

A leaf that is cut out is removed from both copies. Its outputs become
inputs that the two share, and its inputs become pairs that must be proved
equal, so a leaf cut out never hides a difference, and the script refuses
to cut out a module of the mutated file. For M57 the sample registers and
the rounding inputs that they drive are left unpaired, because they do
differ. The rounding's first stage reads them only when the sample valid
bit is set, and that bit comes from the same valid last term that loaded
both copies a cycle earlier, so the proof needs the two cycles before that
stage (depth 2). At depth 1 it is not proved. ``dv/mutants_waived.tsv``
gives the reasons.
