Formal proofs of command accounting and bounded service
=======================================================

The first invariant says that every fetched SQE yields exactly one CQE on
its bound CQ, and that a controller reset or FLR of a function discards the
CQEs of that function alone. No single proof covers the path from the fetch
engine to the host write at a useful size, so the invariant is split into
proofs on clusters of units whose interfaces meet. Bounded service for a
backlogged function is proved on the two schedulers that it depends on, the
function-level deficit round robin of the fetch arbiter and the byte deficit
round robin of the data mover.

Every proof runs SymbiYosys on one harness module in ``dv/formal``. The
harness drives the unit's inputs as free inputs, constrains them with the
assumptions listed below, keeps shadow state (per-tag phases, counters) and
asserts on registered state. Yosys reads the RTL with ``read_slang`` and
``-D SYNTHESIS``, so the assertions inside the units are not part of these
proofs. They run in simulation instead. Every assumption and property is also
written as concurrent SVA in a bind module in ``dv/tb`` and runs in the
top-level tests.

Sizes
-----

The proofs use the package defines, with four I/O queues and eight tags
unless a table says otherwise.

=====================  =====  ======  ======  ===========================
Proof                  FUNC   IOQ     TAG     Unit under proof
=====================  =====  ======  ======  ===========================
``fetch_emit_order``   1      4       8       ``ocn_sqe_fetch_emit``
``tag_pool_once``      1      4       8       ``ocn_tag_pool``
``fetch_arb_service``  2      4       16      ``ocn_fetch_arb_sel``
``dma_service``        2      4       8       ``ocn_dma_sched``
=====================  =====  ======  ======  ===========================

The tag pool keeps 6 admin-only tags per function, so eight tags hold one
function. The fetch arbiter needs two functions to show service against a
competitor, and 16 tags keep its package constants positive. Its tag inputs
are free in the harness, so the tag count does not enter the proof.

Command accounting
------------------

Clusters
~~~~~~~~

``fetch_emit_order`` covers the point where the fetch engine turns reads and
delete markers into the SQE stream. For one watched SQ, the delete marker
leaves only after every SQE of the reads issued ahead of it, and no SQE of
the SQ follows the marker. The watched SQ is slot 0, which loses nothing
because the unit compares slots only for equality. Reads are entries of 1 to
8 SQEs that end at or before the wrap, and entries of other SQs and other
markers interleave freely.

``tag_pool_once`` covers the tag pool. The parser takes a free tag and
allocates it as dispatched, as an internal error completion, or as dropped.
Firmware and the back end send any transfer request or completion for any
tag, the data mover ends any transfer it was given, and the completion
engine releases a completion request once. The tag state RAM is not cleared
by reset, and the tag pool tells tags allocated since reset from the others
by an allocation mark, which holds only while tags are allocated in the
order the free list hands them out. With that order left free, the proof
fails at step 10 with a completion request for a tag that the parser had
taken but not allocated. The proof shows:

* a tag is handed out only when it is free, so no tag is allocated twice;
* a completion request is issued only for a tag allocated as dispatched or
  as an error, and only once per allocation;
* a tag returns to the free list only after its completion request was
  released, or at once when it was allocated as dropped, so no tag is freed
  twice or freed with its command still open.

Composition
~~~~~~~~~~~

The clusters compose into the first invariant as follows. The arbiter issues
no grant for an SQ from the moment its delete starts, and the fetch engine
queues a read entry for every grant and a marker for every delete, in one
issue order. ``fetch_emit_order`` then places every fetched SQE of the SQ
ahead of its marker. The parser allocates one tag for every SQE it takes,
completes an SQE behind a deleting SQ, a matched abort or a failed check as
an error allocation, and drops an SQE only while its function is in reset.
``tag_pool_once`` turns each such allocation into exactly one completion
request, and into none for a drop. The completion engine writes one CQE for
each completion request, to the CQ recorded with the tag at allocation, or
discards it when the function is in reset, and releases the tag once.

The composition assumes the following, and none of these steps is proved
here:

* the arbiter and the fetch engine issue no read of an SQ after its delete
  marker;
* the parser allocates exactly one tag for each SQE it takes, with the SQ's
  bound CQ in the tag's completion context, and drops an SQE only for a
  function in reset;
* the completion engine issues exactly one CQE write or one discard for each
  completion request, discards only for a function in reset, and releases
  each completion once (the completion engine's own proofs cover its
  ordering, not this count);
* the back end and firmware send one completion for every dispatched tag.
  This is liveness, so a stalled back end delays a CQE but never duplicates
  or loses one.

Bounded service
---------------

Fetch arbiter
~~~~~~~~~~~~~

``ocn_fetch_arb_sel`` runs deficit round robin in SQEs across functions. A
function is eligible when it has an SQ queued and holds the credits for a
grant. The proof counts, for one watched function, the cycles in which it is
eligible, is not picked and the grant queue does not hold picks back. The
count restarts at a pick of the function and whenever it is not eligible.
The wait of function f is at most

.. math::

   B_f = 4 \sum_{g \ne f} \big( Q_g + (A_g - 1) L_g \big) + 8

cycles, where Q is the fetch quantum in SQEs, A the largest grant (the
Arbitration Burst, at most 8) and L the fetch-read limit of the other
function. A pick takes at least 4 cycles of the same function, so the sum is
the most SQE charges another function can place ahead of f before a refill.
A grant refunds at most A − 1 unfetched SQEs when its grant done returns, and
at most L grants of a function are out at once. The constant 8 covers the
refill and f's own pick. At the proof's size (2 functions, Q at most 2, A at
most 2, L of 1) the bound is 20 cycles.

Data mover
~~~~~~~~~~

``ocn_dma_sched`` runs deficit round robin in host bytes across the transfer
lists of the functions of one direction. The proof counts, for one watched
function whose list is not empty, the cycles until the scheduler starts a pop
of its list. Cycles in which the scheduler waits on its chunk output or its
terminator output do not count, because those stalls come from the pipe
behind it and not from the other functions. The wait is at most

.. math::

   W_f = \sum_{g \ne f} (2 + 6 Q_g) + 8

cycles, where Q is the DMA quantum in bytes. A turn change costs 2 cycles,
and a pop takes 6 cycles and charges at least one byte, so another function
makes at most Q pops in its turn. The constant 8 covers the last pop of the
other function and the start of f's turn. At the proof's size (2 functions,
8 tags, Q at most 2 bytes) the bound is 22 cycles.

The proof has no function in reset. A function in reset has its transfers
drained ahead of every turn at 4 cycles each, so by reading the RTL the
bound grows by 4 cycles for every transfer drained, at most one for each
tag. That term is not proved.

Assumptions
-----------

=====================  ==========================================================
Proof                  Assumption
=====================  ==========================================================
``fetch_emit_order``   An entry holds until it is taken, with the same kind, SQ
                       and count.
``fetch_emit_order``   Read data arrives only while the head entry is a read, two
                       beats for each SQE.
``fetch_emit_order``   A read holds 1 to 8 SQEs and does not pass the wrap point.
``fetch_emit_order``   No read of the watched SQ follows its delete marker, and
                       the marker is issued once.
``tag_pool_once``      The parser allocates only the tag it took from the free
                       list.
``tag_pool_once``      The data mover ends only a transfer it was given.
``tag_pool_once``      The completion engine releases only a completion request
                       it took, and once.
``tag_pool_once``      The parser allocates tags in the order it took them from
                       the free list.
``fetch_arb_service``  Settings are fixed after reset, and every quantum is at
                       least 1.
``fetch_arb_service``  A function is picked only while it has an SQ queued or a
                       read out.
``fetch_arb_service``  A refund is at most the SQEs granted and not yet
                       refunded, and a pick always finds its SQ at the list
                       head. A grant may fetch nothing and refund its whole
                       charge.
``fetch_arb_service``  A function shows reading from two cycles after each pick
                       until two cycles after its grant done, and shows no slot
                       room from the cycle after it reaches its fetch-read limit
                       of grants out, because the credit unit registers both
                       from its slot count.
``dma_service``        Quanta are fixed after reset and at least 1.
``dma_service``        No transfer arrives for a tag that still has a transfer in
                       the scheduler.
``dma_service``        A chunk id ends translation once after it was cut, and is
                       freed once after that.
=====================  ==========================================================

Besides these assumptions, the harnesses leave out parts of the input space.
``dma_service`` has no function in reset, no charge from the pipe fronts, no
error marks, no SGL chunk cut short and no PI transfer, and every transfer is
1 byte long. ``tag_pool_once`` has no queue
create broadcast and no lookup traffic. ``fetch_arb_service`` fixes the class
weights at 0 or 1.

Results
-------

Each closed or bounded proof is run by ``make formal`` under a time limit of 600 s. A bounded
proof covers every trace of its depth from reset. Times are wall clock on a
shared eight-core machine under a load of 20 to 27, where
``fetch_emit_order`` took 80 s of CPU time. Depth 50 did not finish in 180 s
for either bounded service proof.

=========================  ==========  ==================  ==========  =======
Proof                      Engine      Kind                Result      Time
=========================  ==========  ==================  ==========  =======
``fetch_emit_order``       abc pdr     unbounded           pass        227 s
``tag_pool_once``          abc pdr     unbounded           open        900 s
``tag_pool_once_bmc``      abc bmc3    bounded, depth 12   pass        10 s
``fetch_arb_service``      abc pdr     unbounded           open        1,200 s
``fetch_arb_service_bmc``  abc bmc3    bounded, depth 30   pass        8 s
``dma_service``            abc pdr     unbounded           open        1,200 s
``dma_service_bmc``        abc bmc3    bounded, depth 30   pass        9 s
=========================  ==========  ==================  ==========  =======

An open proof is one that the engine had neither proved nor refuted when it
was stopped at the time given. The three open proofs are kept in
``dv/formal/open`` and run by ``make formal-open`` outside CI. k-induction
with ``smtbmc yices`` at depth 30 was also tried on each and found an
induction counterexample, so each needs further invariants. Their bounded
versions are what ``make formal`` runs and what this document claims. Depth 12 lets about four tags pass through allocation,
completion and release. Depth 30 covers a wait that starts within the first
10 cycles after reset for the arbiter (bound 20) and within the first 8
cycles for the data mover (bound 22). Whether the bounds are tight was not
checked.

Deliberate test bugs
--------------------

Each proof was shown to fail on a copy of the tree with a one-line fault in
the unit. These are deliberate test bugs and are not part of the design.

=========================  ==================================================  ===============
Proof                      Fault                                               Fails at
=========================  ==================================================  ===============
``fetch_emit_order``       ``o_entry_ready`` of ``ocn_sqe_fetch_emit`` taken   step 5
                           at the first SQE of a read (``sqe_go``) instead of
                           its last (``read_end``)
``tag_pool_once_bmc``      a completion of a tag with no active transfer in    step 9
                           ``ocn_tag_step`` leaves the phase dispatched
                           instead of done, so a second completion is taken
``fetch_arb_service_bmc``  the refill condition of ``ocn_fetch_arb_sel``       step 28
                           counts every backlogged function with deficit left,
                           locked or not
``dma_service_bmc``        ``cur_go`` of ``ocn_dma_sched`` ignores the         step 26
                           deficit, so a function keeps its turn while it has
                           transfers
=========================  ==================================================  ===============

Simulation
----------

The bind modules ``tb_ocn_props_fetch``, ``tb_ocn_props_dma`` and
``tb_ocn_props_tag_once`` (in ``dv/tb/tb_ocn_props_tag_once.sv``) carry
every assumption and property above as concurrent SVA and are compiled into
the top-level testbench. The bounds are computed
from the programmed settings with the formulas above, so a top-level run
checks them at full size, beyond the two functions that are proved. The data
mover's wait is counted there only while no function is in reset, as in the
proof.

The check of the tag pool's allocation order reads a queue, so it is an
immediate assertion in the bind module's clocked block.

In a run of the whole of ``make test`` with the bind modules compiled in,
two assumptions of ``fetch_arb_service`` failed, so the proof does not
cover these cases:

- A pick always finds its SQ at the list head. An SQ deleted between pick
  and grant returns the pick's fetch slot instead (top_sq_delete_race, and
  seed 33 of top_random_full).
- A function shows reading from two cycles after each pick until two cycles
  after its grant done. A function whose SQE fetch read fails stops
  fetching with a grant out (top_fetch_error and small/top_fetch_error).

These tests are listed as known issues. A third assumption, that every
grant fetches at least one SQE, failed in top_random_full, where an SQ
whose doorbell added no entry is granted and fetches nothing. It was
removed: the proof now lets a refund return the whole charge, and it still
holds to depth 30. Every other assumption and property held in that run.
