Formal verification
===================

The completion and interrupt ordering of the block is checked with
SymbiYosys on small builds of single units. Each proof has a harness module
in ``dv/formal`` that instantiates one unit, drives every input from a free
signal, restricts those signals with assumptions that describe the
neighbouring units, and keeps shadow state from which the properties are
written. Properties are immediate assertions over registered state, because
the Yosys front end takes no SVA implications.

The same assumptions and properties are written again as concurrent
assertions in bind modules (``dv/tb/tb_ocn_props_cpl.sv``,
``dv/tb/tb_ocn_props_intr.sv`` and ``dv/tb/tb_ocn_props_tag.sv``), which are
bound into the full-size units of the top-level testbench. Every top-level
test therefore checks that the rest of the design keeps each assumption and
that each property holds at the full sizes.

Build size
----------

Every proof reads the RTL with the size defines below and ``SYNTHESIS``
defined, which leaves out the RTL's own concurrent assertions.

================  =====  ========================================================
Define            Value  Note
================  =====  ========================================================
OCN_NUM_FUNC      1      eight tags cannot hold the six admin-only tags of two
                         functions (``ADMIN_TAGS``), so one function is built
OCN_NUM_IOQ       4      four I/O queues and the function's admin queue
OCN_NUM_VEC       4      four MSI-X vectors, all owned by the function
OCN_NUM_TAG       8
OCN_NUM_NS        4
================  =====  ========================================================

A CQ of the completion proof holds two to four entries, so that it fills
after a few completions.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Harness
     - Unit
     - Properties
   * - ``cpl_tail``
     - ``ocn_cpl``
     - Every CQE write to the watched CQ goes to the slot after the previous
       one. No CQE write is issued while the CQ is full, where the CQ is full
       when the slot after the tail is the head last written by the host.
       Interrupt notices never outnumber the CQE write responses without
       error.
   * - ``intr_order``
     - ``ocn_intr``
     - The MSI-X writes put on AW for the watched vector never outnumber
       the CQE events of that vector that have entered the vector pipeline.
       Every such write was queued by a send of the vector, and none is put
       on AW while the vector's mask bit is set. The bounded proof adds that
       after a mask of the watched vector, by a table write that sets its
       mask bit or by a rise of the function levels, the vector queues at
       most one write plus one for each firing of it since the mask, and
       after a rise of the levels at most one write plus one for each write
       it owes since. A write queued in the cycle of the mask was decided
       before it and is not counted.
   * - ``tag_order``
     - ``ocn_tag_pool``
     - No completion request for the watched tag is presented while a
       transfer of that tag is with the data mover. No transfer of the tag
       is handed to the data mover between its completion request and its
       release. A transfer end reaches the state step with the source that
       owns its tag, so the done-queue room it was admitted with is that of
       the queue it pushes.
   * - ``dma_done``
     - ``ocn_dma_done`` (host side) with ``ocn_host_wr``
     - A transfer's end is reported only after its last entry and after the
       host write response of every burst of its data. A transfer that had
       an error response ends as an error with a status other than success,
       or as aborted when its function is in reset. A transfer with no
       error response, no error from the pipe and no function reset ends
       without error.
   * - ``dma_done_buf``
     - ``ocn_dma_done`` (buffer side) with ``ocn_buf_axi``
     - The same properties for H2B transfers, with the buffer's write
       response to every AXI burst of the transfer's buffer writes. A
       transfer whose only error is a buffer write response ends with
       Internal Error.

The watched CQ, vector and tag are free constants, chosen by the solver in
the reset cycle, so a proof covers every one of them.

Together the proofs cover the second and third invariants of the block from
the tag pool onward. The tag pool holds a completion until the data mover
reports the end of the command's transfer, the completion engine writes a CQE
only into a free slot and tells the interrupt unit only after the CQE's write
response, and the interrupt unit writes no more MSI-X messages for a vector
than the CQE events of that vector it has taken. The data mover reports the
end of a host-bound transfer only after the write responses of all its data
(``dma_done``), and of a buffer-bound transfer only after the buffer's write
responses of all its data (``dma_done_buf``).

Each harness is run three ways: an unbounded proof, a bounded proof with
``abc bmc3`` to the stated depth in cycles from reset, and a cover run with
``smtbmc yices`` that must reach every cover statement of the harness within
the same depth. The unbounded proofs of ``cpl_tail`` and ``intr_order`` run
k-induction with ``smtbmc yices`` over 6 cycles, which holds because each
harness asserts, and proves with the properties, the invariants listed in the
section of its unit. That of ``tag_order`` runs
k-induction with ``smtbmc bitwuzla`` over one cycle on the invariants of the
tag pool section. The cover statements show which cases the bounded proof
reaches.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Harness
     - Cover statements
   * - ``cpl_tail``
     - a completion of the watched CQ parked because the CQ is full, and a
       CQE written into the last free slot of the watched CQ
   * - ``intr_order``
     - an MSI-X write of the watched vector put on AW, a queued write of it
       withdrawn, a write owed by the coalescing sweep, a write owed by a
       table write that unmasks the entry with its PBA bit set, and a table
       write that unmasks the entry while a withdrawn write of it is still
       queued
   * - ``tag_order``
     - a held completion released by the end of the tag's transfer, and a
       transfer end of the watched tag
   * - ``dma_done``
     - an error end of a transfer that had an error response, an end
       without error after the responses of its bursts, an error end taken
       from the error record of an earlier chunk, and an error mark of a
       chunk that had an error response
   * - ``dma_done_buf``
     - an error end of a transfer whose only error was a buffer write
       response, an end without error while other buffer writes are
       outstanding, a request cut into two bursts at a 16-beat boundary, and
       an error mark of a chunk that had an error response

Results
-------

Figures are wall clock on a shared eight-core machine under heavy load
from other jobs, from the runs named below the table.

.. list-table::
   :header-rows: 1
   :widths: 28 14 18 14 26

   * - Proof
     - Engine
     - Bound
     - Result
     - Run time
   * - ``cpl_tail``
     - smtbmc yices, k-induction
     - unbounded
     - pass
     - 165 s
   * - ``cpl_tail_bmc``
     - abc bmc3
     - 13 cycles
     - pass
     - 141 s
   * - ``cpl_tail_cover``
     - smtbmc yices
     - 13 cycles
     - pass
     - 128 s
   * - ``intr_order``
     - smtbmc yices, k-induction
     - unbounded
     - pass
     - 18 s
   * - ``intr_order_bmc``
     - abc bmc3
     - 22 cycles
     - pass
     - 169 s
   * - ``intr_order_cover``
     - smtbmc yices
     - 22 cycles
     - pass
     - 15 s
   * - ``tag_order``
     - smtbmc bitwuzla, k-induction over 1 cycle
     - unbounded
     - pass
     - 138 s
   * - ``tag_order_bmc``
     - abc bmc3
     - 15 cycles
     - pass
     - 251 s
   * - ``tag_order_cover``
     - smtbmc yices
     - 17 cycles
     - pass
     - 232 s
   * - ``dma_done_bmc``
     - abc bmc3
     - 12 cycles
     - pass
     - 54 s
   * - ``dma_done_cover``
     - smtbmc yices
     - 12 cycles
     - pass
     - 31 s
   * - ``dma_done_buf_bmc``
     - abc bmc3
     - 12 cycles
     - pass
     - 176 s
   * - ``dma_done_buf_cover``
     - smtbmc yices
     - 13 cycles
     - pass
     - 115 s

The bounded and cover rows of ``tag_order`` come from runs at a load
average of about 50, where most of the time is Yosys. The unbounded row is
from one run of ``bash scripts/formal.sh tag_order`` at a load average of
about 24, which took 83 s of CPU time, about 40 s of it in Yosys. Its
invariants are immediate assertions on the state of the current cycle, so
induction over one cycle closes. Written as clocked assertions they check
the state of the cycle before, and the same proof needed induction over 3
cycles, which took 1,260 s at a load of 50 (132 s of CPU time at a load of
about 5). With ``smtbmc yices`` in place of bitwuzla, on a trial form with
the admission rule of the step cut to a free signal, the one-cycle step was
still undecided when it was stopped after 580 s. The three ``cpl_tail`` rows come from one run of
``bash scripts/formal.sh cpl_tail cpl_tail_bmc cpl_tail_cover`` with three
jobs at a load average of about 33, after the CQ head check against the CQEs
sent on W was added. The ``intr_order`` and ``intr_order_bmc`` rows come
from one run of ``bash scripts/formal.sh intr_order intr_order_bmc`` with two
jobs, and the ``intr_order_cover`` row from a run of its own, both at a load
average of 6 to 9. The two ``dma_done`` rows come from
separate runs on the same machine at a
load average of about 8. At a load of 50 to 60 an earlier form of the proof
took 504 s. The unbounded form of ``dma_done`` (in
``dv/formal/open``) was not run to a result. The two ``dma_done_buf`` rows
come from one run at a load average of about 50. Its unbounded form in
``dv/formal/open`` ran 1,200 s under ``abc pdr`` without a result, and
k-induction with ``smtbmc yices`` at depth 6 failed its induction step on
the assertion that no buffer write response is owed at the end. Closing it
needs invariants that tie the shadow count of each tag to the track queue,
the buffer port's split request and its write slots, and none were
written.

Completion engine
-----------------

The harness of ``cpl_tail`` plays the queue context store, the tag pool, the
register unit, the host write port and the reset manager. It returns the CQ
context two cycles after each lookup, with the base at ``qidx`` × 64 KB so
that the CQ and slot of every CQE write can be read from its address. The
shadow state of the watched CQ is the host head, set by each head doorbell,
and the written tail, advanced by each CQE write accepted on AW. Both return
to zero when the CQ is created.

The bounded proof and the cover run check each CQE write on AW. The
unbounded proof (parameter ``AT_QUEUE``) checks each CQE where it enters the
CQE write queue in ``ocn_cpl_out``, which keeps AW in queue order, and then
advances the tail at that point. For it the harness asserts, and proves
along with the properties, these invariants:

- the CQ word in the state RAM holds the shadow tail, one ahead while the
  CQE is in the last stage, and the shadow head lies from the head in the
  head RAM to the RTL tail. The RAM head may lag the shadow head, because
  the unit refuses a head past a CQE whose W beat has not gone out;
- every head doorbell of the CQ on its way through the doorbell skid and the
  first two stages lies between the RAM head and the shadow head in arrival
  order, and the newest of them is the shadow head;
- the forwarded CQ word and head seen by the decision stage equal the RAM
  contents;
- before the watched CQ is created, no operation, doorbell, completion or
  chain entry of it is in the unit and its live flag is clear. While its
  create is on its way, nothing of the CQ sits in a later stage or in the
  chain queue, and the shadow head, the shadow tail and every doorbell of
  it on its way are zero;
- the chain queue count agrees with its pointers, and the interrupt notice
  queue holds no more entries than the CQE write responses without error
  that have not yet been matched by a notice.

The unbounded proof creates the watched CQ once. It may be invalidated,
and every other CQ is created and invalidated freely. The bounded proof and
the cover run create the watched CQ any number of times.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - every input
     - no valid input during the reset cycle
   * - completion requests
     - the tag is not already in the unit (from its request to its release),
       and the CQ and SQ are used slots and the CQ exists
   * - head doorbells
     - the CQ exists, the head is below the CQ size, and a doorbell of the
       watched CQ names a head from the current host head to the written
       tail, so the host frees only entries it has seen written. In the
       unbounded proof the written tail is the tail of CQEs queued for
       writing, which allows more doorbells.
   * - queue broadcasts
     - taken only when the unit is ready. A CQ is created only while it does
       not exist, holds no tag and no head doorbell of it waits at the unit's
       input, and
       not while the function is in reset, with a size of two to four
       entries. A CQ is invalidated only when it exists and holds no tag,
       and during a function reset only after the park list flush is done,
       and never in the cycle a completion request for it is taken.
   * - function reset
     - the reset may start at any time, one park list flush is requested
       during it, and it ends only after the flush is done and the unit
       holds no tag
   * - CQE write responses
     - only while a CQE write beat has been sent without its response
   * - every ready and the CQ size
     - free

Interrupt unit
--------------

The harness of ``intr_order`` plays the completion engine, the register unit,
firmware and the host write port. The function owns all four vectors. The
interrupt proofs also define ``OCN_INTR_OWED_W`` as 3, so CQE events, the
sweep and table writes wait once 7 writes are owed in all. The credit of the watched
vector rises by one for each CQE operation of the vector that enters the
vector pipeline and falls by one for each MSI-X write of the vector put on
AW. The credit saturates at 31, which can only make the check stricter.
Coalescing lets one write stand for several CQEs, so the property bounds the
number of writes and does not pair each write with one CQE.

For the unbounded proof the harness asserts, and proves with the
properties, these invariants:

- the credit covers every write the vector still holds: a CQE operation of
  it in stage 1, its PBA bit, an active coalescing count and the owed count
  in its coalescing word (or in the write about to reach the RAM), a send
  of it in stage 2 and its writes in the send queue;
- the writes of the vector queued by sends and not yet put on AW or
  withdrawn equal its entries in the send queue;
- a held BAR operation is a table read, a table write or a PBA read, and a
  write is queued from stage 2 only by a send operation there;
- no send of the vector leaves stage 2 while its mask bit is set, and every
  write of it in the send queue is marked withdrawn or dropped while its
  mask bit is set;
- the send queue count plus the sends in stages 1 and 2 is at most 4;
- the owed flag of the vector is set exactly when its coalescing word holds
  a nonzero owed count;
- the coalescing word read for an operation of the vector equals the RAM
  contents when neither of the two forwarded writes is for that vector.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - every input
     - no valid input during the reset cycle
   * - CQE events
     - each event follows its count-in pulse (``i_intr_push_valid``) by at
       least one cycle, with at most two counted in and not yet taken, and
       names function 0
   * - MSI-X table and PBA accesses, control requests, clears
     - name function 0, and are otherwise free (any entry, data, mask,
       coalescing setting or tick)
   * - MSI-X write responses
     - only while a write beat has been sent without its response
   * - MSI-X enable, function mask, function reset, readies
     - free

Tag pool
--------

The harness of ``tag_order`` plays the parser, firmware, the back end, the
data mover and the completion engine. Transfer requests and completions from
firmware and from the back end are free, for any tag, so the proof includes
stray and repeated messages.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - every input
     - no valid input during the reset cycle
   * - free tags and allocations
     - the parser holds at most one tag taken from the free list, and
       allocates that tag next, with function 0 and used queue slots
   * - transfer ends
     - only for a tag with a transfer handed to the data mover and not yet
       ended
   * - tag releases
     - only for a tag whose completion request was taken and not yet
       released
   * - queue broadcasts
     - taken only when the unit is ready, for function 0 and used slots
   * - function reset, lookups, readies
     - free

Both tag pool harnesses keep a reference phase for every tag (free, taken,
open, dropped, completion out, released), set at the free list, the
allocation, the completion request, the release and the push back onto the
free list. For the unbounded forms they assert, and prove with the
properties, these invariants (``dv/formal/ocn_formal_tag_inv.svh``). They
are immediate assertions on the state of the current cycle, so that
k-induction over one cycle can close. A state word is compared by its
phase, admin, active and error fields, which are the fields that decide
phases and transfers.

- the out-of-reset flag of every queue and port of the unit equals the
  reset input of the edge before, and the last pipeline stage pushes
  nothing while the flags are clear;
- the completion and transfer queues and the free list hold counts that
  agree with their pointers, and each of the two queues has room for every
  event in the pipeline that can push it;
- a tag sits at most once in the free list, in the completion queue, on the
  release path and on the transfer path (transfer queue, data mover and
  transfer end), and a tag in the free list is free;
- a tag at or past the allocation mark is free or taken, has nothing in
  the unit and is not being pushed onto the free list, and a tag handed out
  from the counter and not yet allocated is taken;
- while an allocation of a tag is in the pipeline, no completion request,
  transfer or release of the tag is in the unit and the tag is not being
  pushed onto the free list;
- for every tag allocated since reset the state word after the newest write
  agrees with the phase. It is free while the phase is free or taken. While
  the phase is open, a completion request is queued exactly when the word
  is done. The word is done while the request is out or its release is on
  its way. The active flag is set exactly when one transfer of the tag is
  queued, with the data mover or ending;
- the state word seen by the step is the newest one of its tag, the word
  read a stage earlier is the RAM word unless a newer write is forwarded,
  the RAM address copies hold the tag of their stage, every event in the
  pipeline has a kind in range, and each event is marked known exactly when
  its tag was allocated before it entered. An event of an allocated tag
  marked unknown is ahead of the first allocation of that tag;
- an allocation on its way matches the phase set for it, and a recycled tag
  is free in the state RAM while its allocation is on its way;
- the source RAM that the transfer-end lookup reads holds the admin bit of
  every allocated tag, from the allocation's write on, and every transfer
  end in the lookup or the pipeline carries the source of its tag.

``tag_pool_once`` also keeps the completion context of every tag as
allocated and asserts that the completion request carries it. For the
unbounded form it asserts that the context travels unchanged through the
info RAM, the pipeline and the completion queue.

Data mover
----------

The harness of ``dma_done`` plays the B2H pipe and the host. It instantiates
the host write port with only its data client in use and the host-side
instance of ``ocn_dma_done``, and keeps the pipe's track queue of four
entries itself. Every burst that the data client's AW accepts pushes its
entry (tag, function, chunk end, last of the transfer, error and status)
into the queue, and a chunk end without data (a terminator, or a chunk whose
bytes were all skipped) pushes an entry without a burst. The
harness also plays the scheduler's error record, which a transfer's first
entry clears, the unit's marks write, and the unit's queries read one cycle
later. The shadow state per tag counts the bursts of the transfer that have
not had their host B response. The host answers each write slot with any
response, in any order. The data width stays at 256 bits, because the
package does not set it by a define, but the proof reads no data, so the
data bits drop out of the model. Eight write slots are built
(``OCN_HOST_WR_SLOTS``) with eight tags and two functions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - every input
     - no valid input during the reset cycle
   * - data client bursts
     - a length of 1 to 512 bytes that does not cross 512 bytes, and room
       in the track queue. The entry of a burst has the code OK. The
       entries of the transfer's last chunk carry its last flag, and the
       transfer ends at the chunk end among them.
   * - chunk ends without a burst
     - end their transfer when their code is not OK, and never arrive in
       the same cycle as a burst
   * - entries of one transfer
     - none after the entry that ends the transfer until its end is
       reported, all with the function of the first, the entries of a
       chunk together with no entry of another transfer between them, and
       an error flag only with a status other than success
   * - W beats of the data client
     - no more than the beats of the bursts accepted
   * - host B responses
     - only for a slot whose address and last beat were both taken
   * - host ready signals, end ready, function reset
     - free

The harness of ``dma_done_buf`` plays the H2B pipe and the data buffer in the
same way. It instantiates the buffer port with its read side tied off and
the buffer-side instance of ``ocn_dma_done``. Every buffer write request that
the port accepts pushes its entry into the track queue of four entries, and
the shadow state per tag counts the AXI bursts of the transfer's requests
that have not had their buffer B response. A request of up to 64 bytes is
cut by the port into one burst, or two where it crosses a 16-beat boundary.
The buffer answers each write ID with any response, in any order, once its
address and last beat were both taken. W beats are free, because the port
takes only the beats of the bursts it has issued. The data width stays at
256 bits for the same reason as above, and the data bits drop out of the
model. The assumptions are those of ``dma_done``, with buffer write
requests of 1 to 64 bytes in place of the data client's bursts and buffer B
responses in place of host B responses.

Command accounting and data mover service
-----------------------------------------

Six more proofs carry steps of the first invariant and the bounded service
of the data mover and the fetch arbiter. Their harnesses, assumptions and bounds are described in
the Formal proofs of command accounting and bounded service document
(sections Command accounting and Bounded service). Each row below gives the
property in short, the sizes, how far it is proved, the run time of the
bounded proof and of its cover run, and the planted fault that makes the
bounded proof fail. Times are from separate runs on the shared machine at a
load average of 30 to 57, those of ``dma_service3`` at about 7. The unbounded forms in ``dv/formal/open`` are
listed under Limits.

.. list-table::
   :header-rows: 1
   :widths: 15 27 13 11 12 22

   * - Proof
     - Property
     - FUNC, IOQ, TAG
     - Kind
     - Time (proof, cover)
     - Planted fault and result
   * - ``cmd_parse_once``
     - one tag, one allocation and at most one command per SQE, with the
       SQE's queues and CID, drops only in reset, leaves within 6 ready
       cycles
     - 2, 4, 8
     - bounded, depth 15
     - 224 s, 154 s
     - ``ocn_cmd_parse`` keeps its tag after an SQE
       (``end else if (1'b0) begin`` for the tag clear): FAIL, the one-tag
       assertion (an SQE taken without a tag) at step 4
   * - ``cpl_once``
     - at most one CQE and one release per completion request, the CQE on
       the request's CQ and the release posted after it or discarded in
       reset
     - 1, 4, 8
     - bounded, depth 13
     - 90 s, 208 s
     - ``ocn_cpl`` writes the CQE of a function in reset
       (``if (1'b0) begin`` for ``if (in_reset) begin``): FAIL, the assertion
       that a request whose function stays in reset gets no CQE, at step 8
   * - ``cpl_once_head``
     - a CQ head doorbell past the oldest CQE of its CQ whose beat the host
       W channel has not taken is refused and raised as an invalid doorbell,
       with the head kept, on one watched CQ
     - 1, 4, 8
     - bounded, depth 13, and a cover run of 13 steps
     - 1,269 s, 261 s, at a machine load of 40 to 65
     - the CQ head check of ``ocn_cpl`` against the decided tail was not
       run as a proof fault. The unit test cpl fails on a copy with the old
       rule (event info 00262004, expected 00272004)
   * - ``fetch_arb_delete``
     - no grant of an SQ after its idle report for a delete, none out at
       that report, one grant out per SQ
     - 1, 4, 8
     - bounded, depth 12, and a cover run of 13 steps
     - 45 s, 53 s
     - ``ocn_fetch_arb_list`` treats a deleting SQ as live
       (``assign l_live = l_sq_valid && !i_func_rst[l_fidx];``): FAIL at
       step 10 (abc bmc3 does not name the assertion)
   * - ``dma_service3``
     - a backlogged function of three waits at most the bound of the byte
       deficit round robin (36 cycles at the proof's quanta and lengths),
       with charges, cuts, function resets and transfers taken in reset
     - 3, 4, 8
     - bounded, depth 40
     - 13 s, 50 s
     - ``ocn_dma_sched`` gives function 0 no turn
       (``assign drr_req = nonempty_r & ~i_func_rst & ~FUNCS'(1);``):
       FAIL, the bound assertion at step 39, after 53 s of solver time.
       The fault of ``dma_service_bmc`` passes to depth 40 in 7 s.
   * - ``fetch_arb_service3``
     - while a watched function of three waits, the others together get at
       most the sum of their quantum plus largest grant less one in SQEs
       fetched and in grants, with idle functions coming back and grants
       that fetch nothing
     - 3, 4, 16
     - bounded, depth 20
     - 295 s, 99 s
     - ``ocn_fetch_arb_sel`` gives a function that is neither eligible nor
       locked its whole quantum (``deficit_r[f] <= apply_r ? deficit_refill
       : (!elig_r[f] && !lock[f]) ? quantum : ...``): FAIL, the window bound
       at step 11
   * - ``sqe_fetch_grant``
     - a read only of SQEs granted for its SQ and posted by the host, from
       the next unread slot and never across the wrap, a delete marker only
       for its request and behind every SQE read, and every SQE in queue
       order with the CQ of its SQ
     - 1, 4, 8
     - bounded, depth 13, and a cover run of 12 steps
     - 26 s, 22 s, at a machine load of about 6
     - ``ocn_sqe_fetch`` reads to the wrap point whatever the tail
       (``assign to_tail = to_wrap;``): FAIL at step 9. A fault that gives
       every SQE its own slot as its CQ (``s3_cqidx_r <= s2_r.qidx;``)
       passes to depth 13, because no SQE leaves the engine within 13
       cycles of reset.

Deliberate test bugs
--------------------

Each bounded proof, and the unbounded interrupt proof, was run once against
a planted one-line fault, applied to a copy of the tree and never present in
the RTL. These are deliberate test bugs. Each bounded run failed on the
assertion named below, at the cycle from reset given.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Fault
     - Result
   * - ``cpl_tail_bmc``
     - ``ocn_cpl``: ``assign full = tail_next == head;`` made
       ``assign full = 1'b0;``
     - FAIL, the not-full assertion at cycle 9
   * - ``cpl_tail``
     - the same fault
     - FAIL, the induction step fails on the not-full assertion after 135 s,
       while the base case of 6 cycles holds. SymbiYosys reports ERROR,
       because the solver stops while it writes the induction trace.
   * - ``cpl_tail_bmc``
     - ``ocn_cpl_out``: the interrupt notice queue pushed when a CQE is
       queued (``.i_in_valid (i_cqe_valid)``) in place of at its write
       response
     - FAIL, the interrupt notice assertion at cycle 8
   * - ``intr_order_bmc``
     - ``ocn_intr``: the sweep fires without the active flag
       (``s1_fire = state_ok &&``)
     - FAIL at cycle 9. A run of the same fault with ``smtbmc yices`` in
       place of abc names the invariant that the credit covers the writes
       the vector holds.
   * - ``intr_order``
     - the same fault
     - FAIL, the induction step fails after 1 s on the same invariant,
       while the base case of 6 cycles holds. SymbiYosys reports ERROR,
       because yices stops with an error while it writes the induction
       trace.
   * - ``tag_order_bmc``
     - ``ocn_tag_step``: a completion is never held for an active transfer
       (``end else if (1'b0) begin``)
     - FAIL, the completion request assertion at cycle 10
   * - ``tag_order``
     - the same fault
     - FAIL, the induction step fails after 24 s of CPU time on the
       invariant that an active tag is dispatched or held, while the base
       case of 1 cycle holds. SymbiYosys reports ERROR, because
       yosys-smtbmc stops with an error while it writes the witness file of
       the induction trace.
   * - ``dma_done_bmc``
     - ``ocn_dma_done``: the error of a write response is ignored
       (``assign b_err = 1'b0;``)
     - FAIL, the assertion that an error response makes an error end, at step 10
   * - ``dma_done_bmc``
     - ``ocn_dma_done``: a track entry is taken without its write response
       (``assign o_trk_ready = room;``)
     - FAIL, the assertion that no write response is owed at the end, at step 4
   * - ``dma_done_buf_bmc``
     - the same fault in the buffer-side instance
     - FAIL at step 4
   * - ``dma_done_buf_bmc``
     - ``ocn_buf_axi``: a write slot retires without its response
       (``assign retire = wr_count_r != '0 &&`` in place of
       ``wr_done_r[wr_tail_r] &&``)
     - FAIL at step 7

Bind modules in simulation
--------------------------

The bind modules were run in these top-level tests, built with
``bash scripts/run_test.sh --build-top``, and every one passed: top_random_1,
top_random_2, top_db_events, top_cq_wrap, top_cpl_behind_xfer, top_msix,
top_coalescing_mask, top_reset_parked, top_cq_shared, top_sq_delete and
top_flr. The rest of make test was not run with them. An earlier form of
the CQ create assumption, which allowed no head doorbell of any CQ at the
unit's input, failed in top_random_1 and was narrowed to the created CQ.

The bind modules of the command accounting, completion count, delete and data
mover proofs (``dv/tb/tb_ocn_props_parse.sv``,
``dv/tb/tb_ocn_props_cpl_once.sv``, ``dv/tb/tb_ocn_props_arb_delete.sv`` and
``dv/tb/tb_ocn_props_dma_done.sv``) carry every assumption and property of
their harnesses. The first three are bound into their units and the last into
``ocn_top``, because it follows bursts from the B2H pipe through the host write
port. Where a harness labels a CQE by a CID equal to its tag, the bind module
pairs CQEs with tags in the order the completion engine queues them, and checks
the CQ where the CQE is queued. With them compiled in (``COVERAGE=0``, seed 1),
top_enable, top_io_queues, top_abort, top_xfer_errors, top_flr, top_sq_delete,
top_dma_drr and top_random_1 passed. top_sq_delete_race stopped at the known
failure of the arbiter service bind module at 37,867,000 ps, as it does without
them. That run had an earlier form of the arbiter delete bind module, which
required the reset walk to wait for the arbiter's function idle report and
checked walked SQs further. top_reset_parked and top_random_full_1 failed on an
earlier form of the data mover assumption, which wrongly required a chunk end
without data to end its transfer (the front emits one for a chunk of skipped
bytes). With that corrected, and with the final arbiter delete bind module,
top_flr passed again, and top_reset_parked (26,745,000 ps) and
top_random_full_1 (39,461,000 ps) failed on the next data mover assumption,
which required the entries of a chunk to be bursts only. A chunk whose last
bytes are skipped ends with an entry without a burst. That assumption was
corrected in the proof and the bind module as well, and with the final bind
modules both tests passed.

The invariants that the unbounded ``cpl_tail`` proof and the unbounded
tag pool proofs assert are written again as concurrent SVA in
``dv/tb/tb_ocn_props_cpl_tail.sv`` and ``dv/tb/tb_ocn_props_tag_inv.sv``,
bound into ``ocn_cpl`` and ``ocn_tag_pool``. The completion engine's are
checked for every CQ. The tag pool's per-tag invariants scan queues, so
they are immediate assertions in a clocked block, checked in each cycle
for every tag that an event names (the tag in the last pipeline stage, the
tag at the queue outputs, the tag handed out and the tag allocated), and a
tag handed out from the free list is checked to sit in it once. The
assumption that an invalidate never meets a completion request for the
same CQ is checked there as well. That the watched CQ is created once is a
restriction of the unbounded proof and is not checked in simulation. With
both modules compiled in (coverage on, seed 1), top_flr, top_reset_parked,
top_cq_shared, top_random_1, top_random_2, top_random_3 and
top_random_full_1 to top_random_full_3 passed.

The tag pool module also checks the invariants added for induction over one
cycle: a tag past the allocation mark, or with its allocation in the
pipeline, is not being pushed onto the free list and has no release on its
way, every pipeline event has a kind in range, and an event of an
allocated tag marked unknown is ahead of the first allocation of that tag.
It also checks the context of every queued completion request. The state
words there are compared whole, which is stronger than the proofs. With
these checks and the queue checks of ``tb_ocn_props_tag_once`` compiled in
(coverage on, seed 1), top_tag_full_depth and top_tag_partition passed.
The other top-level tests were not run with them.

The properties of ``dma_done_buf`` are checked by
``dv/tb/tb_ocn_props_dma_done_buf.sv``, bound into ``ocn_top``. It names
each buffer write request by the job that the H2B pipe's split was cutting
when it queued the request, counts the AXI bursts of every request at the
buffer port and pairs each burst with its write ID on AW. It also checks the
assumption of the proof that the write entries of the track queue come in
the order of the requests, one for each, so that the done unit pairs each
entry with the response of its own request. An earlier form of the module
failed in top_random_full_1 and top_random_full_2 on its check that an H2B
transfer with no error response ends without error. The fault was in the
check, not in the pipe. It declared the tag popped from its request queue
with an initializer inside a clocked block, which gives the variable static
lifetime, so the queue was never popped and every burst was charged to one
tag. The tag that failed had buffer error responses to all eight of its
bursts and ended with Internal Error, as the rule requires. The same fault
made the module's count of owed responses hold for every other tag without
checking anything. A later form that popped the queue before it read the
request's tag lost the count of every request that emptied the queue, and
failed with an owed count of −1 in the same two tests. With the final
module and ``tb_ocn_props_fetch_grant`` compiled in (``COVERAGE=0``, seed
1), top_random_full_1 to top_random_full_3, top_host_error,
top_double_errors, top_dma_drr, top_pi_formats, top_sq_delete, top_flr,
top_fetch_error and top_abort passed, and in top_random_full_1 the tag whose buffer writes
all had error responses now ends as the check expects. The lean and small
builds and the rest of make test were not run with them.

Running
-------

``make formal`` runs every ``dv/formal/*.sby`` in its own folder under
``$(BUILD)/formal``, ``JOBS`` at a time, each under ``FORMAL_TIMEOUT``
seconds (default 600). The unbounded proofs that have not closed, or
that close only past that limit (the unbounded forms of the command
accounting, delete and data mover proofs, and two of the bounded service
proofs) are kept in ``dv/formal/open`` and are not part
of ``make formal``. ``make formal-open`` runs them outside CI, each under
``FORMAL_OPEN_TIMEOUT`` seconds (default 1,800). It prints PASS or FAIL per proof and a closing line
with the counts. A proof passes only when SymbiYosys reports PASS: an
unbounded proof must close, a bounded proof must hold to its depth and a
cover run must reach every cover statement. A failure, an error, a time-out
or an undecided result fails, and so does a missing tool.

Limits
------

- The mask property of ``intr_order_bmc`` covers a withdrawn write that
  meets an unmask by a table write only as far as 22 cycles from reset
  allow. The table write that takes a queued withdrawn write is reached at
  step 14 of the cover run, but a trace that goes on to queue a second write
  for the vector needs more cycles than the bounded proof runs. That case
  rests on the unit test of the interrupt unit and on the bind module, which
  checks the same property at full size in every top-level test.
- The bounded completion proof reaches a full CQ and a parked completion
  but not a tail wrap, a park list replay or a flush, which lie beyond 13
  cycles from reset. Those cases rest on the unbounded proof of
  ``cpl_tail``, which covers every reachable state of its harness with the
  watched CQ created once, and on the bind modules in simulation.
- ``dma_done`` and ``dma_done_buf`` cover the two sides of the data mover's
  completion. That the B2H pipe pushes one track entry per host burst, in
  burst order, is an assumption of ``dma_done``, checked by its bind module
  in simulation. The same assumption of ``dma_done_buf`` for buffer write
  requests is checked by its bind module. The proof takes requests of 1 to
  64 bytes, which the port cuts into one or two bursts, while the pipe sends
  requests of up to 512 bytes that never cross a 512-byte boundary, so the
  port issues one burst for each. The bind module checks that rule.
- The unbounded forms of ``cmd_parse_once``, ``cpl_once``,
  ``fetch_arb_delete`` and ``dma_done`` are kept in ``dv/formal/open``.
  ``abc pdr`` ran 600 s on each of the first two without a result, and
  the other two were not run unbounded. ``dma_service3`` has no unbounded
  form.
- Head doorbells of the watched CQ that lie beyond the written entries are
  left out of the bounded ``cpl_tail`` proof, and those beyond the queued
  entries out of the unbounded one. The completion engine refuses a head
  past the oldest CQE whose W beat has not gone out, and the proofs do not
  check that refusal. The bind module raises an error for a doorbell between
  the written and the queued tail.
- The proofs are of single units. The channels between them are covered by
  the bind modules in simulation only.
- The interrupt proof bounds the number of MSI-X writes by the CQE events of
  the vector. A write that is early but paid for by an earlier coalesced
  event is not told apart. Its mask check covers the entry's mask bit only,
  not ``i_func_mask`` or ``i_msix_en``.
