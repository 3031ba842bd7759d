=================
Krump-LOD design
=================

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
to the texture unit in per-warp order. LOD queries take a separate path
through the geometry-LOD gate, which answers each at a fixed latency. The
port-level rules are in *Krump-LOD interface*, and we do not repeat them here.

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
             query req ──►┌──────────────┐
                          │ geometry-LOD │──► query answer
                          │ gate         │
                          └──────────────┘
            APB ──► registers ──► bias, clamps, n·d clamp, descriptor base, invalidate,
                                  group budgets, level counts and error table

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
     - Screens the request (``krl_screen``), allocates a tag
       (``krl_tag_alloc``), sends the read, the lookup and the position phase,
       appends the tag to its warp's list, keeps the per-tag state and the cone
       table, and dispatches ready tags (``krl_dispatch``).
   * - ``krl_attr_fetch``
     - AXI read master for records, with per-ID in-order tracking and the
       record buffer.
   * - ``krl_desc_cache``
     - 64-entry fully associative descriptor cache with its own read master.
   * - ``krl_geom_pos``, ``krl_geom_attr``
     - The two geometry phases, built from the xf operators. The position
       phase first scales the direction by a power of two. The attribute phase holds the curvature term
       (``krl_curvature``, with ``krl_oct_decode``) and the major axis
       (``krl_major_axis``).
   * - ``krl_sfu``
     - log2, reciprocal and reciprocal square root lanes (``krl_sfu_lane``)
       with a fixed latency.
   * - ``krl_lod_gate``
     - Geometry-LOD gate with its group error table.
   * - ``krl_cone_update``
     - Status priority, λ sum, clamp and rounding, outgoing cone.
   * - ``krl_rob``
     - Warp lists (``krl_warp_lists``), result RAM and retirement in per-warp
       order.
   * - ``krl_regs``
     - APB4 registers.
   * - ``krl_fp_two_diff``, ``krl_fp_sop``, ``krl_fp_mul``, ``krl_fp_lzc``
     - xf operators of the geometry phases and the gate (exact difference,
       sum of products, product, leading-zero count). ``krl_fp_sop`` is built
       from ``krl_fp_sop_term`` and ``krl_fp_sop_sum``.
   * - ``krl_sfu_table``
     - Coefficient tables of the SFU lanes, the only generated RTL.
   * - ``krl_fifo``, ``krl_lowest_set``, ``krl_rr_pick``
     - FIFO on flops, lowest-set-bit finder and round-robin picker.
   * - ``krl_ram_1r1w``, ``krl_ram_1r1w_mask``
     - RAM wrappers, without and with a write mask, mapped to the ASAP7
       register-file macros above 4,096 bits and to flops below.
   * - ``krl_pkg``
     - Configuration struct, request and response structs, number formats,
       register offsets and the packing of stored rows.

Intake and dispatch
===================

The intake accepts a hit on an even cycle when a tag is free, the
descriptor cache can take a lookup and the dispatcher has neither asked for
the slot to be skipped nor closed the port (see below). Screening is
combinational, so the lookup and the attribute read request leave in the
accept cycle itself, and ARVALID rises one cycle later. The warp-list append
follows one cycle after acceptance and the position phase starts on the next
even cycle, two cycles after acceptance. A hit that fails screening sends no
read and no lookup. Its record
and descriptor count as done from the start, so it still flows through both
phases and keeps its place in its warp.

Tags come from a free bitmap with one pre-picked free tag, so nothing needs
initializing after reset. The pick goes round-robin over the tag's low four
bits, which are also its AXI read ID, so consecutive reads use different IDs
and one slow read holds back as few others as possible in the memory's
in-order return. When every tag is in flight, a tag freed by the reorder
buffer is offered for allocation in the cycle it comes back, so an even cycle
can accept a hit with it at once. If no hit takes it, it becomes the
pre-picked tag without a pass through the bitmap. Per tag we keep allocated,
position reported, record done, descriptor done and dispatched bits, plus the
error flags. A tag is ready when the first four are set and the fifth is not.
The record-done event feeds the pick directly, because it is normally the
last of the three, so a tag whose RLAST arrives while the dispatcher is idle
leaves one or two cycles later.

The dispatcher picks on odd cycles and issues on even ones, one tag every two
clocks. Ready warp heads go before other ready tags, and we sort them into two
classes. A tag whose descriptor resolve comes in the same cycle as its last
other event, or after it, is in the fill class, because one fill can resolve
many waiting tags at once. A hit with an error status (failed screening, a
fetch error or a descriptor error) is in the fill class too, because the
latency limit does not apply to it and it must not hold back a hit to which it
does. Every other ready head is a prompt head. A hit without an error whose
descriptor hits at lookup is always a prompt head, because the cache answers
three cycles after acceptance and the position report comes six cycles after
it at the earliest.

Prompt heads go in order of a key. The intake counts pick slots of two cycles
each in 8 bits and gives every head the slot in which it first had its record,
its descriptor and its head status as its key. For a hit that meets the
conditions of the latency limit (*Krump-LOD interface*, section Latency) the
record comes last, one cycle after its RLAST, so the key is the slot of its
record, however far its position phase has got. The response leaves
attr_end + 5 cycles after the pick, and the limit falls 39 cycles after RLAST
because the read latency counts from the cycle after acceptance. Such a hit
therefore meets the limit if it is picked no more than
S = ⌊(32 − attr_end) / 2⌋ slots after its key, which is 2 slots in builds with
the curvature term and 6 in the others, and one slot more if its record came in
the odd cycle of its slot. Keys wrap, and two keys are compared by the sign of
their difference, which is safe because no waiting prompt head is 128 slots
old.

A prompt head made ready by its position report in the cycle before a pick is
the report head. Short reads make such heads, and they come with keys a few
slots old. Every other prompt head enters a queue, with one entry per warp
list, in the order it becomes a ready head, and carries its key there. A head
made ready by its record, its descriptor or a promotion gets its key in that
same slot, so the queue holds its keys in order, apart from a report head that
found the hold taken. Each odd cycle picks the first of these that exists:

#. a fill head, when one has waited while ``FillShare`` (4) prompt heads were
   picked in a row, unless the prompt heads of the next item are short of
   slack;
#. the prompt head with the earliest key of the held head, the report head and
   the queue front, with ties going in that order;
#. the lowest new prompt head;
#. a fill head, round-robin by tag from the one after the last fill head picked;
#. any ready tag, round-robin by tag from a second pointer.

A report head that is not picked waits in a one-entry hold and competes with
its key at the next pick. If the hold is taken and keeps its head, the report
head enters the queue in the next cycle.

The record event is the latest input of the pick, because the port budgets
leave it 70% of the cycle. The intake therefore finds the report head's ready
and class bits from its registered state and a compare of the record tag with
the report tag, and the slack rule is evaluated for both cases of the report
head before it is known. On the current RTL ``make synth SYNTH_TOP=krl_intake``
leaves 328 ps of setup slack on the record event's worst path.

For example, let hit H of warp 0 have a cached descriptor and a 60-cycle read,
while warps 1 to 31 send a cached hit with a 2-cycle read every even cycle.
Each of those is a report head. H enters the queue with its record and the key
of that slot, and only report heads whose records came before it can go first.
H's two R beats push the later reads back by two cycles, and the R channel
carries at most one record every two cycles, so at most one key falls in each
slot and every hit is picked within its S slots. If the stream hits failed
screening instead, they would all wait in the fill class and H would leave at
the next pick, or at the one after if a fill head's share fell due.

The share keeps a steady stream of prompt heads from starving the fill class.
A fill pick delays each of the held head, the report head and the queue front
by one slot, and whichever goes first delays the others by one more. We
therefore take it only when the candidate with the earliest key has at least
one slot to spare (S minus the slots since its key) for each candidate present.
Otherwise the share is given up for that pick and stays due. While hits are
accepted one every two clocks nearly every slot is taken, so the prompt heads
catch up only in the slots that the R channel leaves empty. Whether such gaps
come depends on the reads, and the intake tells the dispatcher which case it is
in by the number of tags in use (from acceptance until the reorder buffer
returns the tag). By Little's law that number is the accept rate times the
mean tag life, so at one hit every two clocks it is half the mean tag life in
cycles.

With read latencies spread over 50 to 200 cycles a tag lives for its read plus
the fixed phases, so well over half the tags are in use, and the spread of the
reads leaves gaps in the R channel in which the fill class is served. For
example, when one fill releases 31 heads in every block of 340 hits,
``make unit`` (intake testbench, test ``target 340``) sees at most 49 shares
given up in a row, 113 to 118 tags in use at every count that could skip a
slot, and no accept slot lost.

A stream of short reads holds few tags. ``make unit`` sees 26 to 32 tags in
use with 2-cycle reads (test ``late stream``) and 52 to 58 with 60-cycle reads
(test ``fill stream``) when a share could skip a slot. There the records can
fill every slot of the R channel. While fewer than 64 tags are in use (half of
them), the dispatcher therefore has the intake hold ``hit_req_ready_o`` low in
the next accept slot once a share has been given up 8 times (``PaceAfter``),
and again after every further 32 (``PaceEvery``). One read latency later a
record is missing from the R channel, the oldest prompt head is picked with no
new one behind it, and the share can be taken. With so few tags in use the
skipped slot comes back within one short read.

A skipped slot does not always come back. The memory can bunch records, so
that the R channel stays busy in every slot whatever the accepts do. When a
share has been given up 64 times in a row (``GiveUpFew``, 128 cycles) while
fewer than 64 tags are in use, or 2,048 times in a row (``GiveUpMax``, 4,096
cycles) however many are in use, the dispatcher therefore closes the port. The
intake holds ``hit_req_ready_o`` low until no fill head is left, and the
dispatcher goes on picking by the same rules. Every pick now dispatches a tag,
because a fill head is always there to be picked when no prompt head is, and
no tag dispatched while the port is closed can come back before it opens.
After at most one pick per tag (128 picks, 256 cycles) no prompt head is left
and every fill head has gone, and the port opens again at the accept slot
after the last fill head is dispatched. We close early with few tags in use
because there a skipped slot that does not come back only drains the memory's
backlog, and the shorter reads that follow can put two keys in one slot, where
a prompt head can miss its slack. ``GiveUpMax`` bounds the wait
where the reads are long, and ``make unit`` sees runs of at most 49 given-up
shares there. A fill pick is never forced, so a prompt head under the latency
limit never loses a slot it needs, whether the port is open or closed.

For example, let warps 24 to 31 wait on one fill while warps 0 to 23 send
cached hits with 60-cycle reads every even cycle. Every record makes a prompt
head that is picked in its own slot, and about 55 tags are in use. When the
fill releases the eight heads, the first two shares are taken, which leaves
the queue two heads deep, and the third is given up. After 8 picks the intake
skips one accept slot, a slot without a record follows 60 cycles later, and
the share is taken at the next pick. Each released head therefore waits about
one read latency rather than for as long as the stream lasts, and the stream
loses one accepted hit for each of them. If the memory instead returns the
records one every two clocks with no gap, the first released head has its
share given up 64 times, the port closes, and the 30 or so hits still waiting
for their reads are dispatched first, one per slot, followed by the eight
released heads. The port is then closed for a little more than one read
latency. If a fill instead releases the heads of warps 0 to 30 together, which
takes 62 cycles to dispatch, and warp 31 gets the RLAST of a hit whose
descriptor was cached a few cycles later, that head takes the next pick, ahead
of every fill head still waiting.

Each cycle the two new prompt heads with the lowest and highest tag enter the
queue. When the queue, the hold and the report head are empty the pick takes
the lowest new prompt head directly, so an idle dispatcher loses no cycle to
the queue. Three new prompt heads appear together only when an RLAST, a
position report and a promotion meet in one cycle. The middle one then waits a
cycle, and a newer head with a lower or higher tag can enter ahead of it. For
example, if tags 3, 9 and 14 become prompt heads together, 3 and 14 enter
first, and if tag 1 becomes one in the next cycle, 1 and 9 enter then, in that
order. Fill heads keep no age order.

A tag that is not a head is picked only when no head is ready. It leaves within
its class's bound once the tags ahead of it in its warp retire and it becomes
the head. The RTL asserts the following waits of a ready head, counted in
cycles from the first cycle it is a ready head to its dispatch, with H the
number of warps (32) and T the number of tags (128). A fill head sees at most
T picks of other fill heads. While the port is open every ``FillShare`` +
``GiveUpMax`` picks hold one fill pick, whatever the tags in use, and once it is closed at most T picks
are left. A fill head with no other fill head ahead of it therefore leaves
within 2 × (``FillShare`` + ``GiveUpMax`` + T) = 4,360 cycles. The fill bound
holds only because the intake keeps the port closed, so the dispatcher's formal
proof assumes that of the intake. At its small sizes the proof gives a tighter
bound for prompt heads.

.. csv-table:: Wait bounds of ready heads
   :header: "Class", "Bound (cycles)", "Default build"
   :widths: 20, 50, 30

   "Prompt head", "3H + 2 + 2 × (⌊(3H + 2) / 8⌋ + 1)", "124"
   "Fill head", "2 × (``FillShare`` + ``GiveUpMax`` + 1) × T", "525,568"

At dispatch the record, the descriptor and the dispatch info are read from
their RAMs in the same cycle and arrive together one cycle later, on an odd
cycle, which is when the attribute phase takes them. The position phase's
results come later still, each group at its own cycle.

Cone tables and the hit schedule
================================

The position phase does not hand over one finished row. It writes its results
in up to four groups, each into its own table at a fixed cycle, and the
attribute phase reads each group at a fixed cycle after dispatch, shortly
before it needs it. A tag waits for the position report rather than for the end
of the position phase. The report comes as soon as every later write of the hit
is sure to land before the matching read, so with a short attribute read the
two phases overlap instead of running one after the other.

We count position cycles from the cycle in which ``krl_geom_pos`` takes the
hit, two cycles after acceptance, and attribute cycles from the cycle in which
``krl_geom_attr`` takes it, one cycle after dispatch. Read data is there one
cycle after the read. ``krl_schedule`` in ``krl_pkg`` holds the cycles of each
build, and the position phase, the intake and the attribute phase all take
them from there.

.. list-table:: Cone groups
   :header-rows: 1
   :widths: 16 36 20 28

   * - Group
     - Fields
     - Written in position cycle
     - Read in attribute cycle
   * - Base
     - w_hit, the four logarithms and three zero flags
     - 26
     - 16, or 24 with the curvature term
   * - q/dir
     - q1, q2 and the scaled direction
     - 8
     - 2
   * - F
     - 2·w_hit/D
     - 21
     - 15
   * - Axis
     - The three vertex weights as high and low parts and tails
     - 16
     - 2, or 10 with the curvature term

A reported tag is picked in the next cycle at the earliest and dispatched in
the one after, so attribute cycle j comes no earlier than position cycle
pos_ok + 3 + j. A group written in position cycle w and read in attribute cycle
r is therefore safe when pos_ok + 3 + r > w. The report cycle is the smallest
that meets this for every group of the build, and ``sched_write_first`` checks
the rule at elaboration.

.. list-table:: Position report
   :header-rows: 1
   :widths: 45 20 35

   * - Build
     - pos_ok (position cycle)
     - Groups that set it
   * - Minimal, and the gate alone
     - 8
     - Base
   * - Anisotropic footprint without the curvature term
     - 12
     - Axis
   * - Curvature term, with or without the footprint
     - 4
     - q/dir, F and axis

For example, a hit of the default build accepted in cycle A is reported in
A + 6. If its record and descriptor are already in, it is picked in A + 7,
dispatched in A + 8 and enters the attribute phase in A + 9. Its F is written
in A + 23 and read in A + 24.

The RAM wrapper returns the old row for a read in the cycle of a write to it,
and holds read data only until the next read, so the attribute phase takes each
group in the cycle its data arrives. Every group has its own table with one
writer and one reader, so no table needs a write mux or a bit mask. γ does not
pass through the position phase. It goes into the dispatch info table with the
secondary flag and the screening status at acceptance.

A reset clears the position reports, the line of dispatched tags that drives
the reads and every valid bit, so no write or read of a hit in flight survives
it. The tables need no reset, because a row is always written before it is
read.

Attribute fetch
===============

Read requests wait in a 128-entry queue held in one RAM, so the intake never
stalls on ARREADY. A request goes straight to the AR register when nothing
older is waiting. ARID is the low four bits of the tag, so at most eight tags
share an ID and an eight-deep FIFO per ID holds the rest of each outstanding
tag in order. The R channel is registered first. Beat 0 (UVs and two normals)
goes into a 128 x 256 RAM and word 8 of beat 1 (the third normal) into a
128 x 32 RAM, both written at the tag. A build without the curvature term has
no use for the normals, so it keeps only the six UV words of beat 0 in a
128 x 192 RAM. At RLAST the tag is reported done with an error flag that
covers both beats.

Descriptor cache
================

The cache compares a lookup against all 64 entries in one stage and acts in
the next. The acting stage corrects the match for everything that happened
since the compare (a fill or fill error, an invalidate, a base write, and the
previous lookup's allocation), so two back-to-back misses to one texture
allocate one entry. A hit resolves at once, a lookup that finds its texture
pending merges onto the entry, and a miss allocates an invalid entry or a
valid, unpinned, not stale one and queues a fill on the descriptor port with
ARID set to the entry index. A fill completion wakes every waiting tag by a
128-way compare of the tags' entry indices in the stage after the fill.

Each entry counts its pins, and each tag has a pinned bit, so only tags that
looked up unpin, exactly once, when they read the descriptor at dispatch. An
invalidate or a base write marks entries stale. A stale entry matches no new
lookup, keeps serving the tags pinned to it and is freed when its last pin is
released and no fill is pending. A fill error marks the entry stale and in
error, so it is never reallocated while pinned.

Geometry and the special-function unit
======================================

The hit path computes in one internal float, xf: the FP32 significand with an
11-bit exponent (bias 1023), 35 bits in all, where exponent zero is a signed
zero and there are no denormals. Every intermediate of a screened hit lies
between 2^-745 (an image term u·w of the major axis) and 2^555 (the curvature
factor 2·w_hit/D), far inside the xf range of 2^-1022 to 2^1023, so no
operator of the hit path flushes or saturates. Each operator asserts in
simulation that its packed result does neither unless the exact result is
zero (``xf_range_a``), which catches any fault in this range argument. FP32
request fields and record words become xf where they enter the datapath,
which is exact, so a hit whose intermediates stay in the FP32 range gets the
same bits as an FP32 datapath would give. Only ``w_out`` and ``gamma_out`` go
back to FP32 (``xf_to_fp32``), where they can overflow to ±infinity or flush
to a signed zero. The status rules still compare cc and \|A_uv\| with
2^-126, by an exponent compare beside the log request, and a w_hit below
2^-126 is flushed before it reaches its log, F or ``w_out``.

Both phases are built from two exact operators. ``krl_fp_two_diff`` returns
a − b of two FP32 values as a rounded xf high part and an exact xf low part.
``krl_fp_sop`` sums a parameter number of signed xf products (2 to 12 in this
design, in eleven parameter sets) and rounds the exact sum once to nearest even,
six cycles after its operands, however far apart the products lie and however
many of them cancel. It holds no logic of its own and wires one
``krl_fp_sop_term`` per product into one ``krl_fp_sop_sum``:

* ``krl_fp_sop_term`` is stage 1 of one product. It multiplies the first
  mantissa by each half of the second, which gives two exact partial products,
  and registers them with the product's sign.
* ``krl_fp_sop_sum`` orders the products by exponent sum in stage 1, beside
  the multipliers, and then does stages 2 to 6. It joins each pair of partial
  products into the exact 48-bit product, places every product in one
  accumulator, compresses them in carry-save form, adds, normalizes and rounds.
  With ``HasLow`` set it adds a stage 7, which rounds what the first rounding
  left out and returns it as ``res_lo_o`` one cycle after ``res_o``. With
  ``HasTail`` set as well, stage 8 returns ``res_tail_o`` one cycle later, so
  that the three words hold the sum to 2^-72 of itself. Outputs that a set
  does not have are zero and no logic is built for them.

The outputs follow from the exact sum E:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Case
     - ``res_o``
     - ``res_lo_o``
     - ``res_tail_o``
   * - E = 0
     - +0
     - +0
     - +0
   * - E rounds to a magnitude from 2^-1022 to below 2^1024
     - E rounded once to nearest even
     - R = E − ``res_o`` rounded once to nearest even, +0 when it is zero
     - R rounded once to 48 bits, less ``res_lo_o``, +0 when it is zero
   * - E rounds below 2^-1022
     - a zero of the sign of E
     - the same zero
     - the same zero
   * - E rounds to 2^1024 or more
     - an infinity of the sign of E
     - +0
     - +0

The tail always fits 24 bits, because R rounded to 48 bits and ``res_lo_o``
differ by at most half an ulp of ``res_lo_o``. It has the sign of R, or the
opposite one when ``res_lo_o`` was rounded up. A residual or tail below
2^-1022 is flushed to a zero of its own sign, and the tail is taken from the
low word before that flush. None of the last three cases happens for a
screened hit.

The accumulator keeps every product at its true distance from the products
around it, with one exception. Taken in order of exponent sum, a product
whose top bit lies more than 48 + G places below the top bit of the product
just ahead of it leaves an empty span of more than G bits, and we close that
span up to exactly G bits, with G = c + 26 and c = ⌈log2(n + 1)⌉ for n
products, or G = c + 50 with ``HasTail``. The products above a closed span still add up exactly, and so do
those below it, and in the accumulator as in the exact sum everything below
stays under 2^-26 of the last place of the group just above. That is enough
for both to round alike. Take the highest group between closed spans whose
sum T is not zero. If T fits in 24 bits, it is the result, because what lies
below cannot reach half of its ulp. Otherwise the bits of T decide the
rounding, except at an exact midpoint, where the sign of everything below
breaks the tie. Either way the result depends only on T and on that sign,
and closing the spans changes neither. The residual is T minus the result
plus everything below, so the same holds for ``res_lo_o``, one group further
down when T is exact. The tail reads 48 bits and a guard bit under the leading
bit of the residual, and with G = c + 50 no closed span lies among them. Where
the residual borrows from a group below a closed span, the borrow fills at
least 50 bits with ones in the accumulator as in the exact sum, so the tail
rounds alike there too.

Only the exponent sees the closed spans. Each product carries its place in the
accumulator and its excess, the number of bits closed above it. A leading bit
takes the excess of the last product, in order, whose top bit lies at most
c places below it or anywhere above it, because a group's sum can reach c
places above its first product and never reaches the span above it.

The accumulator has (n − 1)·(48 + G) + 48 bits for the products and c + 1
bits above them for growth and sign, from 129 bits for two products to 911
bits for twelve (557 bits for six with ``HasTail``). Stage 1 forms the difference of every pair of exponent sums,
which gives both the order and each product's distance from the one just
ahead of it, cut to 48 + G. Stage 2 adds these gaps into places and
excesses. Stage 3 shifts each product to its place, takes the one's
complement of a negative one over the whole accumulator and compresses every
row, with the ones of the negative rows in a row of their own. Stage 4 adds
the two rows and takes the magnitude. Stage 5 counts the leading zeros in
chunks, picks the excess and takes 24 bits, a guard bit and a sticky bit, and
stage 6 rounds and packs. The residual is the part of the magnitude below the
24 bits, negated when ``res_o`` was rounded up, and it is exact, so stage 7
rounds it once with the excess taken at its own leading bit. With ``HasTail``
stage 7 also rounds the residual at its 48th bit and keeps the 25-bit
difference from ``res_lo_o``, and stage 8 normalizes and packs it. We give the
tail a stage of its own because a leading-zero count and a second shift after
the rounding would not fit in stage 7.

For example, the triangle (−2^127, −2^127, 0), (3, 2, 0), (2, 1, 0) has the
exact edges e1 = (2^127 + 3, 2^127 + 2, 0) and e2 = (2^127 + 2, 2^127 + 1, 0),
held as high and low parts, and c = (0, 0, −1). The eight products of c_z fall
in three tiers about 127 places apart, so both spans between them are closed.
The two products of high parts cancel near 2^254, the four of high and low
parts cancel exactly near 2^128, and the two products of the low parts leave
3·1 − 2·2 = −1, which is c_z.

We split the operator this way because the sets of 8 and 9 terms are too
large to lay out whole, and their terms and sum can be laid out apart. The
cross product components use all four partial products of the high and low
edges, which is what keeps thin triangles accurate. A single product is
rounded by ``krl_fp_mul``, which gives the same result as a one-term sum and
can return it after three to six cycles. A sum whose factors b are all powers
of two (q1 and q2 below) is built with no multipliers. A hit enters each phase
at most every two clocks, so each operator serves two operations of a hit,
selected by the phase bit.

The position phase takes 26 cycles in every build. The attribute phase hands a
hit to the cone update 17 cycles after it takes it, or 25 with the curvature
term, and γ_out and the axis follow two cycles later. The SFU lanes answer exactly five
cycles after a request. log2 splits the operand into its exponent and mantissa
and evaluates a quadratic piece of log2(1 + x) from a table of coefficients,
with 64 pieces per function (and two sets for rsqrt, by exponent parity).
The operand is an xf, so log2 returns an s10.20 value whose integer part is
the unbiased exponent, and rcp and rsqrt return the 1.20 mantissa with a
12-bit exponent (−e − 1 and −⌊e/2⌋ − 1 for the unbiased exponent e). The
position phase packs the reciprocal of D/2 back into xf with no range check,
because D/2 lies between 2^-299 and 2^262. Every lane has one owner that sends it one function, so the configuration
gives each lane that function alone, and the lane holds only its table and its
output path. The table is generated by ``scripts/gen_sfu_table.py``, which
replays the lane's integer datapath over every mantissa and checks the error
bound and that log2 never decreases across the joins of its pieces.

Curvature and the major axis
============================

Everything that needs only the request runs in the position phase. For the
curvature term it forms q1 = 2·p1 − p0 − p2 and q2 = 2·p2 − p0 − p1 straight
from the positions, each rounded once. They equal 2·e1 − e2 and 2·e2 − e1 of
the exact edges and are written eight cycles in. The reciprocal of
D = \|e1\|² + \|e2\|² + \|e2 − e1\|² comes from the third position lane, and a
three-cycle multiply gives F = 2·w_hit/D in position cycle 21. F is the last
operand to arrive, so the attribute phase does not fold it into q1 and q2 but
applies it as one factor of its last sum.

The attribute phase decodes the three octahedral normals to exact integer
vectors, takes their reciprocal square roots from the SFU and refines each
with one Newton step. The sum (n̂1 − n̂0)·q1 + (n̂2 − n̂0)·q2 is formed from the
exact differences of the integer normals, so equal encodings give exactly zero
and nearly equal ones stay accurate. The last sum adds γ, F times that sum and
F times the Newton corrections. q1 and q2 stay below 2^131 and F lies between
2^-388 and 2^555, so F needs no scaling. It enters only through the products
F·N and F·(s·C) of the last sum, which stay between about 2^-600 and 2^412,
inside the xf range. The sign of Σ n̂_k·d sets the signs of its
terms, so it gives γ plus or minus the term directly, with no negation
afterwards.

For the major axis the position phase computes the barycentric weights of d
projected in their triple-product form. With g_k = p_(k+1) − p_(k+2), the edge
opposite vertex k (indices taken mod 3), the weight of vertex k is
w_k = (d × g_k)·c. So w1 and w2 are the interface's B1 and B2 scaled by the
same factor, and the three weights sum to zero. The Gram form
(d·e1)(e2·e2) − (d·e2)(e1·e2) cancels badly on thin triangles, and even the
triple products need both factors carried as high and low xf pairs, because a
thin world triangle with an ordinary UV map magnifies any error across the
triangle by one over the sine of its angle. So the side vectors s_k = d × g_k
and c = p0 × p1 + p1 × p2 + p2 × p0 are each formed from the positions as one
sum of products held as three words (high, low and tail). Each weight is then
kept as three words of its own: the first-order products of those words,
summed exactly and rounded to a high and low pair, and the second-order
products, summed and rounded once as the tail. A nearly singular UV map
magnifies the error of the weights themselves, which is why the low part is
kept, and where d projected runs along an edge the weight of the opposite
vertex cancels far below its terms, which is why the second-order products are
kept. For example, a map with u0 near −5·10^7 and the other
coordinates near 10^-4 would turn the axis by 0.09 if the weights were rounded
to 24 bits alone.

Each weight comes from its own edge. Taking w0 as −(w1 + w2) fails on a
triangle with one vertex far from the other two, where w1 and w2 nearly cancel
and their sum falls below the error of either. For example, with p0 about
1.7·10^19 away from p1 and p2, which lie about 3,000 apart, B1 = 9.18·10^35 and
B1 + B2 = −1.44·10^20 (2^-52.5 of B1), and v0 = 9.2·10^21 carries that sum into
the image. Formed from g0 = p1 − p2, w0 keeps its full accuracy.

The side vectors s1 and s2 share three operators on alternate cycles, s0 has a
fourth operator for x and y and the free odd slot of the cz operator for z, and
w0 has a weight sum of its own beside the one for w1 and w2. Everything starts
as the hit arrives. The high words of s and c are there in position cycles 6
and 7, the low words a cycle later and the tails a cycle after that. The
first-order sums of w1 and w2 start in cycles 8 and 9 and that of w0 in 9. The
second-order sums start in cycle 9 for w2 and w0 and in 10 for w1, which takes
s1 and c from a second set of registers because the first already holds the
next hit's. Both kinds end by cycle 16, when the weights are written. The λ
path keeps its own c from the exact edges. All nine parts go into the axis
table unscaled. Only the ratio of the weights matters, but a common scale that puts
the largest in [1, 2) would push the image terms of a smaller one below the xf
range when the two are far apart (weights of 2^392 and 2^-596 give terms near
2^-1137).

The attribute phase forms each image component from the UV differences to one
vertex, the pivot j, as (u_a − u_j)·w_a + (u_b − u_j)·w_b, where a and b are the
other two vertices. This is twelve products of the record's UV values and the
three parts of the weights, summed with one rounding, so no difference is
rounded.
Because the weights sum to zero, every pivot gives the same exact image. We
choose, for u and v apart, the vertex whose coordinate has the smallest FP32
exponent, as explained below. The two components are aligned to a 16-bit fixed
point, and one reciprocal square root normalizes them.

Accuracy of the major axis
==========================

The interface holds each component of the axis to 2^-10 of the exact direction
wherever \|d projected\| ≥ 2^-10·\|d\| and a float64 evaluation of its formula
is within 2^-12. Here we bound what the block loses. The bounds assume that
``krl_fp_sop`` rounds the exact sum of its products once and that its three
words hold a sum to 2^-72 of itself.

Our target for each weight is an error of at most about
2^-47·\|w_k\| + 2^-70·T_k, where T_k = Σ_i \|s_k,i\|·\|c_i\| is the size of
its terms. A float64 evaluation rounds the same terms at about 2^-53·T_k, so
where d projected runs along an edge and the weight of the opposite vertex
cancels far below its terms, our weight stays far more accurate than the
float64 one. For example, the weight of vertex 1 of the triangle (0.580, −0.261,
−0.509), (−0.890, 0.448, −0.390), (0.253, −0.550, 0.567) with
d = (0.248, 0.775, 1.36) is about 2^-45.6 of its terms. With 48 bits of s and c
the axis came out as (0.6459, −0.7634) for the exact (0.651044, −0.759040).

We meet the target as follows, writing h, l and t for the high, low and tail
words.

* Each component of s_k and of c is held as three words that are within
  2^-72 of it. The low word is at most about 2^-24 of it and the tail 2^-48.
* The first-order sum W1 = Σ_i (s_h·c_h + s_h·c_l + s_l·c_h) is exact and
  rounded to a high and low pair, which is within 2^-48·\|W1\|.
* The second-order sum W2 = Σ_i (s_h·c_t + s_l·c_l + s_t·c_h) is at most
  3·2^-48·T_k and is rounded once, within 0.75·2^-70·T_k.
* The products left out (s_l·c_t, s_t·c_l and s_t·c_t) and the error of the
  three words of s_k and c add at most 2^-70·T_k.

So each weight is within 2^-48·\|w_k\| + 1.75·2^-70·T_k of its exact value.
In the geometry testbench (``make unit``) the worst weight comes within
0.25 of 2^-47·\|w_k\| + 2^-69·T_k.

* The image sum is exact and rounded once, so with pivot j its error is at most
  2^-24·\|a\| + Σ_(k≠j) \|uv_k − uv_j\|·ε_k, where ε_k is the error of
  weight k above.
* The fixed-point steps add less than 2^-13 to each component. The alignment
  truncates below 2^-15 of the larger component, the rsqrt mantissa is good to
  about 2^-20 and the rounding to s1.14 adds 2^-15.

An error e of the image moves each component of the unit vector by at most
2·\|e\|/\|a\|. So the axis is within 2^-10 of the exact direction wherever
both

   \|a\| ≥ 2^-35·Σ_(k≠j) \|uv_k − uv_j\|·\|w_k\| and
   \|a\| ≥ 2^-56·\|c\|·Σ_(k≠j) \|uv_k − uv_j\|·\|d × g_k\|

hold. The first asks that the image not cancel below 2^-35 of its weighted
parts, and the second that it not cancel below 2^-56 of the bound on its
terms. Two choices keep the right-hand sides small. Each weight is bounded by
its own edge, so a vertex far from the other two only enters through the
weights of its two long edges, with the UV differences between the near
vertices. And the pivot has the smallest exponent, so
\|uv_k − uv_j\| < 3·\|uv_k\| and the bounds are at most three times those of
the plain sum u0·w0 + u1·w1 + u2·w2, while a UV offset common to the three
vertices cancels in the differences and adds nothing. In the plain sum the
error would grow with the offset.

A float64 evaluation of the interface's formula rounds the Gram products and the
differences du_k to 53 bits. Its terms are larger than \|s_k\|·\|c\| by one
over the sine of the triangle's angle, so it meets 2^-12 through accuracy only
where the image stays above about 2^-39 of terms that are at least as large as
ours, far inside the second condition. A weight that cancels therefore no
longer limits the axis where float64 meets the bound. Float64 also rounds each
weight and each difference to 53 bits, so it needs the image to stay above
about 2^-40 of its weighted parts. Against our 2^-35 in the first condition a
band of up to 2^5 remains, where the image itself cancels, as for a UV map that
is nearly singular along d projected. There float64 can be accurate while the
bound does not promise 2^-10, because the first-order pair keeps 48 bits of
each weight to float64's 53.

Float64 can also meet 2^-12 by chance, when its own error falls along the
larger component of the image. The far-vertex example above is such a hit.
Float64 gets B1 + B2 wrong but returns (0.0000000074, 1.0) for the exact
(0.000158, 1.0). The bound above holds there by a wide margin, because w0 comes
from its own short edge, and the block returns (0.000122, 1.0) in the geometry
testbench (``make unit``). Such hits are
covered by tests rather than by this argument, with far-vertex triangles in the
geometry testbench and the random ranges of ``range_random``.

Cone update and reorder buffer
==============================

The cone update applies the status priority, forms the λ sum in fixed point
with two extra fraction bits so that the halves and the quarter stay exact,
applies the n·d clamp, rounds to s5.8 and clamps. It takes three cycles. The
sum is 36 bits (s13.22). The logs of an xf lie within ±1,024, so every
partial sum stays within ±2,500 and the sum never wraps.

The reorder buffer keeps the hits of each ordering domain as a linked list of
tags. A list is selected by the low log2(``num_warps``) bits of the warp, and
the append, the tail, the busy flag and the head all use the same bits, so a
hit of any warp joins exactly one list. In the default build there are 32
lists, one per warp. A build with fewer warps also stores the warp bits above
the list index in the lane row, which gives the response its full warp. Each
list holds its head and second tag in flops with their done flags, and one
list can retire every clock. The round-robin pick over the lists also takes a
head whose result is written in the same cycle. The RAM still returns the old
row then, so the written result is kept in a register and used in its place. A
result for a warp head reaches the response port in two cycles. The retire
pick reads the result and lane rows, and the tag goes back to the intake from
a flop in the next cycle, as the response enters the output queue. This keeps
the pick's compare against the incoming result tag off the path into the tag
allocator. A new owner of the tag writes the rows no earlier than its append.
Because a tag returns as its response enters the three-deep output queue, up
to three responses wait there beyond the 128 tags.

Geometry-LOD gate
=================

The gate flushes denormal inputs as it registers a query, then screens it and
reads the group's level count. The width comes from ``krl_fp_sop`` (two terms,
one rounding in xf, then ``xf_to_fp32``, which together are the single FP32
rounding of the width) and the reciprocal of the budget from the gate's own SFU lane,
and both arrive together. The budget is read as the reciprocal is requested,
two cycles after acceptance. The product of width and reciprocal becomes a compare key
with the FP32 exponent, and two flags mark a scaled width below or above the
FP32 range. The group's row of the error table is read eight cycles after
acceptance, the sixteen strict compares run in parallel and the highest
passing level is picked. The level is held one more cycle, so the answer
leaves exactly twelve cycles after acceptance. The table is one 64 x 512 RAM
with a write mask, so APB writes one level at a time.

RAMs
====

Each cone group has its own table of 128 rows, and a build has only the tables
of its features. The base group is 151 bits wide. It holds w_hit as the FP32
``w_out``, the logs of w_hit, cd and cc (s10.20) and three flags. The scaled
direction gives dd in [1, 12), so its log is stored as s2.20 and sign-extended
where the cone update reads it. The q/dir group holds q1 and q2 in xf and the
direction in FP32 (306 bits), and the F group holds F in xf (35 bits). The
axis group holds the three parts of the three vertex weights in xf, 315
bits. The reorder-buffer row is 82 bits, plus 46 bits of minor level and major
axis in builds with the anisotropic footprint. ``krl_pkg`` packs the result
groups of a build into that row and unpacks them, leaving the missing fields
zero. The RAM wrapper tiles a row in 64-bit macro columns, so the macro count
follows the width.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Storage
     - Default build
     - Minimal build
     - Form
   * - Cone tables
     - 128 x 151, 128 x 306, 128 x 35 and 128 x 315
     - 128 x 151
     - 3, 5, 1 and 5 register-file macros (3 in the minimal build)
   * - Dispatch info (secondary flag, status and γ)
     - 128 x 37
     - 128 x 37
     - One register-file macro
   * - Record buffer
     - 128 x 256 and 128 x 32
     - 128 x 192
     - 4 and 3 macros, the 128 x 32 part in flops
   * - Attribute request queue
     - 128 x 49
     - 128 x 49
     - One register-file macro
   * - Reorder-buffer results
     - 128 x 128
     - 128 x 82
     - Two register-file macros
   * - Gate error table
     - 64 x 512
     - none
     - Eight 64 x 64 register-file macros with write masks
   * - Descriptor store
     - 64 x 32
     - 64 x 32
     - Flops
   * - Per-tag lane
     - 128 x 5
     - 128 x 5
     - Flops
