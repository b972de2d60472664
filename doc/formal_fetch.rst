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

======================  =====  ======  ======  ===========================
Proof                   FUNC   IOQ     TAG     Unit under proof
======================  =====  ======  ======  ===========================
``fetch_emit_order``    1      4       8       ``ocn_sqe_fetch_emit``
``tag_pool_once``       1      4       8       ``ocn_tag_pool``
``fetch_arb_service``   2      4       16      ``ocn_fetch_arb_sel``
``fetch_arb_service3``  3      4       16      ``ocn_fetch_arb_sel``
``dma_service``         2      4       8       ``ocn_dma_sched``
``cmd_parse_once``      2      4       8       ``ocn_cmd_parse``
``cpl_once``            1      4       8       ``ocn_cpl``
``fetch_arb_delete``    1      4       8       ``ocn_fetch_arb``
``dma_service3``        3      4       8       ``ocn_dma_sched``
``sqe_fetch_grant``     1      4       8       ``ocn_sqe_fetch``
======================  =====  ======  ======  ===========================

The tag pool keeps 6 admin-only tags per function, so eight tags hold one
function. The fetch arbiter needs two functions to show service against a
competitor, and 16 tags keep its package constants positive. Its tag inputs
are free in the harness, so the tag count does not enter the proof. The
parser proof builds two functions, because the parser keeps no per-function
tags, so that a reset of one function runs beside the other. The deletion
proof builds one function with its five SQs, the whole arbiter and its
credit unit.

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
* the completion request carries the completion context (function, SQ, CQ,
  SQID, CID and admin flags) written at the tag's allocation;
* a tag returns to the free list only after its completion request was
  released, or at once when it was allocated as dropped, so no tag is freed
  twice or freed with its command still open.

``cmd_parse_once`` covers the parser. The fetch engine sends any stream of
SQEs, delete markers and abort entries of either function, the tag pool
offers any free tag, flush markers and control requests arrive at any time,
and every ready and the function reset levels are free. The harness keeps,
for every tag, the SQE it was given to and what has left the parser for it.
The proof shows:

* the parser takes a new tag only after the last one went to an SQE, and
  takes an SQE only with a tag, so each SQE has exactly one tag;
* each SQE gives exactly one allocation of its tag, carrying the SQE's
  function, SQ, CQ and CID in the completion context;
* a dispatched SQE gives at most one command, to the back end for an I/O
  SQ and to firmware for the admin SQ, and any other allocation gives none;
* an SQE is dropped only when its fetch failed or its function was in reset
  at some cycle from its entry to its allocation, and always when its
  function was in reset at every such cycle;
* an SQE leaves, as its allocation and, when dispatched, its command, before
  more than 6 cycles pass in which the tag pool, both command queues and the
  control response are ready.

``cpl_once`` covers the completion engine with the environment of
``cpl_tail`` (see the Formal verification document, section Completion
engine), without the watched CQ and with a completion's CID equal to its
tag, so that the CID in a CQE's W beat names the request. A queue of the CQs
of CQE addresses accepted on AW pairs each W beat with its address. For
every tag the proof shows that a completion request gives at most one CQE,
on the CQ of the request, and at most one release, posted after that CQE or
discarded without one. A discard happens only when the function was in
reset at some cycle after the request, and a request whose function stays
in reset gets no CQE. The host write port's sent report is a free pulse
for a W beat already taken, at most 2 beats are held, and a B response comes
only after its beat is sent. Under the CQ head rule the first replayed
completion appears at step 13, so the cover run goes to 16 steps while the
bounded proof stays at 13, which no longer reaches a replayed completion.
``cpl_once_head`` builds the same harness with the tag properties left out
and checks the CQ head rule on one watched CQ.

``fetch_arb_delete`` covers the whole fetch arbiter. Doorbells arrive for
any existing SQ, including one being deleted, grants are answered by grant
done messages with any unused count, and credits, settings and the function
reset are free. For every SQ the proof shows that no grant of the SQ is
presented from its idle report after a delete until it is created again,
that at most one grant of the SQ is out with the fetch engine, and that the
idle report comes only for an SQ being deleted with no grant out. An SQ
that the reset walk of its function invalidates is left to the reset drain
from then on, and the proof checks nothing more about it. Tracking walked
SQs as well failed in two forms. When the walk needed only the arbiter's
function idle report, an SQ walked in mid-delete was created again and then
took the late idle report of its delete (step 5). When the walk also needed
the credit unit idle, no grant out, no delete in progress and no doorbell
at the arbiter's input, a walked SQ was still granted (step 9). The harness
does not model the reset manager's drain, so neither trace is known to be
reachable in the block.

``sqe_fetch_grant`` covers the whole fetch engine, with its read order
queue built 8 entries deep (parameter ``ENTRY_DEPTH``, 64 in the block). The
harness plays the arbiter, the queue context store, the register unit and
the host read port. Each SQ base is its slot times 64 KB, so a read on the
host port names its SQ and its first slot. The context store returns the
context two cycles after each lookup, with the CQ and size that the SQ's
create broadcast carried. The host port holds up to four reads, issues or
drops each in order and returns two beats for each SQE of a read it did not
drop. The proof shows, for every SQ:

* a read leaves the host port only for SQEs granted to the SQ and not yet
  read or handed back in a grant done, starts at the slot after the last
  SQE read, never passes the wrap point and never reads beyond the tail of
  the last doorbell;
* a grant done answers a grant that is out;
* a delete marker leaves only for a marker request of the SQ, once, and only
  when no grant is out and every SQE read for the SQ has left;
* every SQE leaves in queue order, only for an SQE that was read, never
  after the SQ's delete marker, and carries the CQ of the SQ's create, which
  cannot change while a grant or an SQE of the SQ is in the engine.

The arbiter's part of the contract is assumed. It grants an existing SQ
with no grant out and no marker request, and a marker request comes only
after the grant done of the last grant (the arbiter's idle report, proved by
``fetch_arb_delete``). The bound on the tail assumes that the host only adds
entries, so a new tail never lies closer to the consumed head than the old
one. An SQ is created only when nothing of it is in the engine: no grant,
no read, no SQE, no delete marker and no doorbell.

Composition
~~~~~~~~~~~

The first invariant follows an SQE from its grant to its CQE through the
links below. Each link names the proof that carries it and how far that
proof goes. Bounded proofs hold for every trace of the stated depth from
reset, and their cover runs show that the depth reaches the case of
interest.

.. list-table::
   :header-rows: 1
   :widths: 44 24 32

   * - Link
     - Proof
     - Kind
   * - The arbiter issues no grant for an SQ once it has reported the SQ
       idle for its delete, and no grant of the SQ is out at that report.
     - ``fetch_arb_delete``
     - bounded, depth 12
   * - Every fetched SQE of an SQ leaves the fetch engine ahead of the
       SQ's delete marker, and none follows it.
     - ``fetch_emit_order``
     - unbounded
   * - The fetch engine reads only SQEs granted for the SQ, and its delete
       marker follows every SQE read for the SQ, after the grant done that
       the idle report waits for. Every SQE carries the CQ bound to its SQ.
     - ``sqe_fetch_grant``
     - bounded, depth 13
   * - The parser takes exactly one tag for each SQE and makes exactly one
       allocation for it, with the SQE's SQ, CQ, CID and function in the
       completion context. A dispatched SQE also gives one command to the
       back end or firmware, and any other gives none. An SQE is
       dropped only when its fetch failed or its function was in reset,
       and always when its function stayed in reset.
     - ``cmd_parse_once``
     - bounded, depth 15
   * - Each allocation as dispatched or as an error gives at most one
       completion request, and a drop gives none. The request carries the
       completion context written at the allocation.
     - ``tag_pool_once``
     - unbounded
   * - Each completion request gives at most one CQE, on the CQ of the
       request, and at most one release, posted after that CQE or
       discarded without one. A discard happens only when the function was
       in reset.
     - ``cpl_once``
     - bounded, depth 13

The composition is therefore not complete. The step through the fetch
engine rests on a bounded proof of 12 cycles. Its cover run reaches a read
of 8 SQEs on the host port at step 8 and a delete marker at step 9, but a
read that ends at the wrap point, a marker behind SQEs that were read and
an SQE leaving the engine lie beyond that depth, so the properties on the
SQE stream (queue order and the CQ) are not exercised by the proof. A
planted fault that gives every SQE its own slot as its CQ passes the
bounded proof for that reason. Its bind module checks every property at
full size in the top-level tests. That the queue context store sends the marker
request only after the arbiter's idle report, and creates an SQ only when
nothing of it is in the fetch engine, is checked in simulation only. The
following step is not proved, and the top-level tests check it end to end,
because the reference model predicts every CQE:

* every allocation as dispatched or as an error eventually gives its
  completion request, and every request is eventually released. Parked
  completions wait for a head doorbell, and a function reset flushes them,
  so this is liveness, like the back end and firmware sending one
  completion for every dispatched tag. A stalled back end delays a CQE but
  never duplicates or loses one.

The parser's service bound is the one step towards liveness that is proved:
an SQE leaves the parser before more than 6 cycles pass in which the tag
pool, both command queues and the control response are ready.

Bounded service
---------------

Fetch arbiter
~~~~~~~~~~~~~

``ocn_fetch_arb_sel`` runs deficit round robin in SQEs across functions, one
grant a turn, with the least recently granted function first. Refunds of
unfetched SQEs are held apart and added at the next refill, and the refill
waits until no grant is in service. While no function is eligible, a
function with SQs queued and deficit left also holds it off. The proof
follows one watched function f through a window. The window is open while f
is eligible (an SQ queued and the credits for a grant), while f has a grant
out or had its grant done in the previous cycle, and while no function is
eligible. It restarts at a pick of f and whenever it is not open. Over the
window the harness counts the grants made to the other functions and the
SQEs they fetched, which is the SQEs granted less the refunds of those
grants. Both counts stay at or below

.. math::

   S_f = \sum_{g \ne f} \big( Q_g + A_g - 1 \big)

where Q is the fetch quantum in SQEs and A the largest grant (the
Arbitration Burst, at most 8). This is the bound of the specification
(section Arbitration and credits), whose 7 is A − 1 at a burst of 8. Another
function is granted at most its deficit, which never exceeds Q, plus one
grant's overshoot before the refill that f waits for. After that refill f
goes before every function granted since f was last granted, so another
function gets at most one more grant, and only if it had none before the
refill. A grant charges at least one SQE in its round, because its refund
waits for the refill, so the count of grants obeys the same bound. The
count of grants also bounds the wait of f in cycles once the time that a
grant spends in service is bounded, which the fetch engine sets and the
proof leaves free.

The bound is proved at two sizes, with Q at most 2, A at most 2 and at most
one grant out per function. At two functions (``fetch_arb_service_bmc``,
with class weights of 0 or 1) S is at most 3. At three functions
(``fetch_arb_service3_bmc``) S is at most 6, and the weighted class lists
stay empty, so no class credit limits a function and the proof reaches
depth 20 within the time limit. At both sizes a function can go idle with
deficit left and come back, and a grant can fetch nothing and refund its
whole charge. These are the two cases that an earlier selector got wrong. It
gave an idle function a fresh quantum at once, and it put refunds straight
back into the deficit, so a function whose grants fetched nothing kept its
deficit positive and held off the refill. ``fetch_arb_service3_cover``
reaches, within 14 steps, both cases inside an open window, a refill inside
a window, a count of SQEs equal to the bound, and a pick of the watched
function after three grants to the others.

The service harness also asserts that no weighted class of a function is
picked while an urgent grant of that function is in service, because the
urgent SQ is off its list until its grant done requeues it and must still
keep strict priority. With one grant out per function that assertion cannot
fire, so ``fetch_arb_urgent_bmc`` runs the two-function harness with two
grants out per function to depth 30. A selector that offers the weighted
classes whenever the urgent list is empty fails it at step 9.

The small proofs build the selector with a quantum of two bits
(``QUANTUM_W``), which narrows its deficit registers to 5 bits. The
deficit arithmetic is the same at every width.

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

``dma_service3`` proves the bound at three functions with the parts that
``dma_service`` leaves out: charges from the pipe fronts, chunks cut short
by translation, and function resets. The front charges a chunk once, when
it frees the chunk's id. The charge may hand back at most the bytes that
translation cut from the chunk, because those bytes are charged again with
the rest of the transfer, and it may add bytes for short bursts. Resets
change at any time, and a transfer may arrive for a function in reset, as a
transfer admitted by the tag pool just before the reset starts does. The
wait is counted as before, and also not in cycles in which the scheduler
drains a function in reset or in which the watched function's deficit is
negative. A negative deficit is the function's own debt from charges after
its last pop, which the round robin repays by design. With L the largest
chunk in bytes and K the chunks out at once, another function makes at most
Q + (L − 1) K pops in its turn, because a pop charges at least one byte net
and a hand-back returns at most L − 1 bytes of a chunk cut before the turn.
The wait is at most

.. math::

   W_f = \sum_{g \ne f} \big( 2 + 6 (Q_g + (L - 1) K) \big) + 8

cycles. At the proof's size (3 functions, Q of 1, transfers of 1 or 2 bytes
so L = 2, one chunk out at a time so K = 1, and charges of any size) the
bound is 36 cycles. The proof runs to depth 40, so it covers a wait that
starts within the first 3 cycles after reset. The cover run reaches, within
22 cycles, a hand-back, a pop after a wait of more than 16 cycles, and for
each of the three functions a transfer taken while it is in reset, a drain
pop while it is in reset, a chunk cut short by translation and written
back, and a charge from the pipe front. A wait close to the
bound was not reached. A cover of a wait of 32 cycles ran past 600 s at
step 33, and whether the bound is tight was not checked.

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
``fetch_arb_service``  A grant done answers a grant of its function that is out,
                       and refunds at most that grant's SQEs. A pop that finds
                       its list changed is such an answer to the pick of the
                       cycle before, with its whole count refunded.
``fetch_arb_service``  While any grant is out, the list unit shows a grant in
                       service.
``fetch_arb_service``  A function shows no slot room from the cycle after it
                       reaches its fetch-read limit of grants out, because the
                       credit unit registers its slot count before the room.
``dma_service``        Quanta are fixed after reset and at least 1.
``dma_service``        No transfer arrives for a tag that still has a transfer in
                       the scheduler.
``dma_service``        A chunk id ends translation once after it was cut, and is
                       freed once after that.
``dma_service3``       The assumptions of ``dma_service``.
``dma_service3``       A charge comes with the free of a chunk id, for the
                       chunk's function, and hands back at most the bytes that
                       translation cut from the chunk.
``dma_service3``       A chunk cut short by translation keeps 1 byte or more
                       and less than its length.
``cmd_parse_once``     The tag pool offers only a tag that the parser neither
                       holds nor has given to an SQE still in the parser.
``cmd_parse_once``     Messages from the fetch engine are SQEs, delete markers
                       or abort entries, and name a built function.
``cpl_once``           The assumptions of ``cpl_tail`` on completion requests,
                       head doorbells, queue broadcasts, the function reset and
                       the write responses, without those on the watched CQ.
``fetch_arb_delete``   A grant done answers a grant that is out, with its
                       function and admin pool and an unused count no larger
                       than the grant.
``fetch_arb_delete``   A doorbell names an existing SQ.
``fetch_arb_delete``   An SQ is created only when it does not exist and has no
                       grant out, and a delete starts only for an existing SQ
                       not being deleted.
``fetch_arb_delete``   An SQ is invalidated after its idle report, or by the
                       reset walk of its function while the function is in
                       reset.
``sqe_fetch_grant``    A grant names an existing SQ with no grant out and no
                       marker request, for 1 to 8 SQEs.
``sqe_fetch_grant``    A marker request names an existing SQ with no grant out,
                       once, and no grant of the SQ follows it.
``sqe_fetch_grant``    A doorbell names an existing SQ, with a tail below the
                       size that does not move closer to the consumed head.
``sqe_fetch_grant``    An SQ is created only when nothing of it is in the
                       engine, and invalidated only with no grant out, after
                       its delete marker left or while its function is in
                       reset.
``sqe_fetch_grant``    The host port issues or drops each read once, in order,
                       and returns two beats for each SQE of a read it issued.
=====================  ==========================================================

Besides these assumptions, the harnesses leave out parts of the input space.
``dma_service`` has no function in reset, no charge from the pipe fronts, no
error marks, no SGL chunk cut short and no PI transfer, and every transfer is
1 byte long. ``tag_pool_once`` has no queue
create broadcast and no lookup traffic. ``fetch_arb_service`` fixes the class
weights at 0 or 1 and has no settings change, and ``fetch_arb_service3``
also keeps the class lists empty. ``dma_service3`` keeps one chunk out at a time, every
quantum at 1 and every transfer at 1 or 2 bytes, and has no error marks and
no PI transfer. ``cpl_once`` labels each completion by a CID equal to its
tag. ``fetch_arb_delete`` takes only SQ broadcasts, for the one function.

Results
-------

Each closed or bounded proof is run by ``make formal`` under a time limit of 600 s. A bounded
proof covers every trace of its depth from reset. Times are wall clock on a
shared eight-core machine under a load of 20 to 27, where
``fetch_emit_order`` took 80 s of CPU time. Depth 50 did not finish in 180 s
for either bounded service proof.

============================  ============  =================  ======  =======
Proof                         Engine        Kind               Result  Time
============================  ============  =================  ======  =======
``fetch_emit_order``          abc pdr       unbounded          pass    227 s
``tag_pool_once``             smtbmc        unbounded          pass    483 s
``tag_pool_once_bmc``         abc bmc3      bounded, depth 12  pass    145 s
``fetch_arb_service``         abc pdr       unbounded          open    1,300 s
``fetch_arb_service_bmc``     abc bmc3      bounded, depth 30  pass    195 s
``fetch_arb_service3_bmc``    abc bmc3      bounded, depth 20  pass    295 s
``fetch_arb_service3_cover``  smtbmc yices  cover, depth 16    pass    99 s
``fetch_arb_urgent_bmc``      abc bmc3      bounded, depth 30  pass    8 s
``dma_service``               abc pdr       unbounded          open    1,200 s
``dma_service_bmc``           abc bmc3      bounded, depth 30  pass    9 s
============================  ============  =================  ======  =======

The ``tag_pool_once_bmc`` time is from a run at a load average of about
50, after the completion context was added to the proof, and most of it is
Yosys. An open proof is one that the engine had neither proved nor refuted when it
was stopped at the time given. The unbounded ``tag_pool_once`` asserts the
invariants of the tag pool section of the Formal verification document and
runs k-induction with ``smtbmc bitwuzla`` over one cycle. It closed in
483 s at a load average of about 25, of which 310 s were CPU time and
about 45 s Yosys. A second run, by ``bash scripts/formal.sh
tag_pool_once`` with a C++ build and other jobs sharing its core, took
879 s, of which 359 s were CPU time, so at such a load it passes the 600 s
limit of ``make formal``. Its invariants were first written as clocked
assertions, which constrain the cycle before, and with k-induction over
3 cycles the last step was still undecided after 1,200 s with yices and
1,500 s each with boolector and with bitwuzla, at a load average of about
50. ``abc pdr`` on that harness reached frame 11 in 1,200 s without a
result. A trial that also cut the admission rule of the tag pool's step to
a free signal, which drops the lengths from the model, was no faster and
was stopped after 307 s of CPU time. The two open proofs are kept in
``dv/formal/open`` and run by ``make formal-open`` outside CI. k-induction
with ``smtbmc yices`` at depth 30 was also tried on each and found an
induction counterexample, so each needs further invariants. Their bounded
versions are what ``make formal`` runs and what this document claims. Depth 12 lets about four tags pass through allocation,
completion and release. Depth 30 covers a wait that starts within the first
8 cycles for the data mover (bound 22). Whether that bound is tight was not
checked.

The three fetch arbiter runs were made at a load of 45 to 55. The open
``fetch_arb_service`` row is for the three-function harness with the class
lists free, a quantum of up to 3, grants of up to 4 and two grants out per
function, on which ``abc pdr`` ran about 1,300 s without a result. The
bounded three-function proof took 250 s to reach depth 19 at the sizes of
the table, and each further step about doubles the time. The bound of the
arbiter is tight at these sizes, because the cover run reaches a count of
SQEs equal to it. The two planted faults below make the three-function
proof fail at steps 11 and 13, well inside its depth.

The results and planted faults of ``cmd_parse_once``, ``cpl_once``,
``fetch_arb_delete``, ``dma_service3`` and ``sqe_fetch_grant`` are given in the Formal
verification document, section Command accounting and data mover service.

Deliberate test bugs
--------------------

Each proof was shown to fail on a copy of the tree with a one-line fault in
the unit. These are deliberate test bugs and are not part of the design.

==========================  ==================================================  ===============
Proof                       Fault                                               Fails at
==========================  ==================================================  ===============
``fetch_emit_order``        ``o_entry_ready`` of ``ocn_sqe_fetch_emit`` taken   step 5
                            at the first SQE of a read (``sqe_go``) instead of
                            its last (``read_end``)
``tag_pool_once_bmc``       a completion of a tag with no active transfer in    step 9
                            ``ocn_tag_step`` leaves the phase dispatched
                            instead of done, so a second completion is taken
``tag_pool_once_bmc``       ``ocn_tag_pool`` takes the context of every event   step 9
                            from the event record instead of the info RAM
                            (``assign p2_info = p2_info_r;``), so a
                            completion request carries an empty context
``tag_pool_once``           the same fault                                      induction step
                                                                                (see below)
``fetch_arb_service3_bmc``  ``ocn_fetch_arb_sel`` gives a function that is      step 11
                            neither eligible nor locked its whole quantum
                            (the earlier idle rule)
``fetch_arb_service3_bmc``  ``ocn_fetch_arb_sel`` adds each refund to the       step 13
                            deficit at once as well as to the store handed
                            back at the refill
``dma_service_bmc``         ``cur_go`` of ``ocn_dma_sched`` ignores the         step 26
                            deficit, so a function keeps its turn while it has
                            transfers
==========================  ==================================================  ===============

The unbounded ``tag_pool_once`` with the context fault fails its induction
step after 40 s of CPU time, on the invariant that the step sees the
context written at the tag's allocation, while the base case of one cycle
holds. SymbiYosys reports ERROR, because yosys-smtbmc stops with an error
while it writes the witness file of the induction trace.

Simulation
----------

The bind modules ``tb_ocn_props_fetch``, ``tb_ocn_props_dma`` and
``tb_ocn_props_tag_once`` (in ``dv/tb/tb_ocn_props_tag_once.sv``) carry
every assumption and property above as concurrent SVA and are compiled into
the top-level testbench. The bounds are computed
from the programmed settings with the formulas above, so a top-level run
checks them at full size, beyond the two functions that are proved. The data
mover's wait is counted there only while no function is in reset, as in the
proof. ``tb_ocn_props_dma`` also counts the wait of ``dma_service3`` through
resets, with its bound computed for chunks of up to 4,104 bytes and all 16
chunk ids out, and checks that a charge comes with its chunk's id free and
hands back no more than translation cut, that a cut keeps 1 byte or more
and less than the chunk, and that a transfer taken while its function is in
reset yields no chunk and ends with ``XD_ABORT``. The bind modules of
``cmd_parse_once``, ``cpl_once``, ``fetch_arb_delete`` and ``dma_done`` and
the tests run with them are listed in the Formal verification document,
section Bind modules in simulation.

``tb_ocn_props_fetch_grant`` (in ``dv/tb/tb_ocn_props_fetch_grant.sv``) is
bound into ``ocn_sqe_fetch`` and carries every assumption and property of
``sqe_fetch_grant``. It follows each read where the engine queues it for the
host port, named by the pipeline's SQ, because SQ bases are not laid out by
slot in the block. The CQ and size of each SQ come from its create
broadcast.

The check of the tag pool's allocation order reads a queue, so it is an
immediate assertion in the bind module's clocked block. The invariants that
the unbounded proof adds on that queue (the tags taken are exactly those
queued, each once, with fresh tags in counter order) are checked there as
well, on the state before every clock edge.

In a run of the whole of ``make test`` with the bind modules compiled in,
two assumptions of an earlier form of ``fetch_arb_service`` failed: that a
pick always finds its SQ at the list head (an SQ deleted between pick and
grant, in top_sq_delete_race and seed 33 of top_random_full), and that a
function shows reading while it has a grant out (a function whose SQE fetch
read failed, in top_fetch_error and small/top_fetch_error). The selector
no longer reads the reading state, and a pop that finds its list changed is
now taken as a grant done that refunds the whole grant, so both cases lie
inside the assumptions above. ``tb_ocn_props_fetch`` checks them, and the
window bound with the largest grant of each function, in every top-level
test.
