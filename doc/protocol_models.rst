Protocol models
===============

The queue protocol is model-checked with Rumur before the RTL of the
completion engine and of the doorbell, arbiter and fetch handshake is written.
Two models sit in ``dv/murphi``. ``ocn_queue_msg.m`` is a message model of one
function, in which every unit handles one message per step. ``ocn_cpl_pipe.m``
is a cycle model of the completion engine's pipeline, in which one rule is one
clock edge. The rules that the models needed are listed below and are binding
for the RTL. Each model runs with::

   rumur --threads 2 X.m --output BUILD/X.c
   cc -O2 -mcx16 -o BUILD/X BUILD/X.c -lpthread
   BUILD/X

and the verifier exits with a nonzero status when a check fails.

Message model
-------------

The model holds one function with two SQs bound to one CQ of three entries and
two tags. SQ 0 has three entries and SQ 1 has two, which keeps the state space
in reach. Units exchange messages over bounded, ordered channels. A handler
that receives a message its state does not expect fails an assertion, so no
message is dropped silently. Idle fields are undefined.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Contents
   * - Host
     - Posts SQ entries and rings the SQ tail, consumes CQEs and rings the CQ
       head after each one, deletes and re-creates an SQ, clears and sets
       CC.EN. Data, CQE and MSI-X writes land in host memory in any order.
   * - Register unit
     - One tail doorbell per SQ on its way to the fetch engine and one CQ head
       doorbell on its way to the completion engine. Doorbells of a function
       in reset are dropped.
   * - Fetch engine
     - Entries between fetch pointer and tail per SQ. A tail doorbell is stored
       and then notified to the arbiter. A grant fetches one SQE and reports
       whether entries are left. The delete marker enters the fetch path.
   * - Fetch arbiter
     - Ready state per SQ (idle, queued, in service, in service with rearm) and
       the tag credits taken at a grant.
   * - Parser
     - One ordered queue of SQEs and delete markers from the fetch engine. The
       reserved tag is allocated, then the SQE is dropped (function in reset),
       completed as aborted (SQ deleting) or dispatched.
   * - Back end
     - Sends a transfer request and the completion of a tag on one ordered
       queue, the completion possibly right behind the transfer request.
   * - Tag pool
     - Admits a transfer and records it active in one step, holds a
       completion while its transfer is active.
   * - Data mover
     - One host write per transfer. Its write response ends the transfer.
   * - Completion engine
     - CQ tail, head copy, park list, replay, reset flush, CQE write.
   * - Interrupt unit
     - One MSI-X write after a CQE write response.
   * - Reset manager
     - The drain and the return of the function to its state after CC.EN.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - How
   * - Every fetched SQE yields exactly one CQE on its CQ, except those
       discarded by a controller reset
     - The host counts fetched SQEs per SQ. A CQE for an SQ with none
       outstanding fails, a tag writes at most one CQE, and a delete response
       fails while a fetched SQE of the SQ has no CQE.
   * - No CQ tail passes the host's head
     - Assertion at every CQE write against the host's head.
   * - No CQE visible before its data
     - When a CQE lands, its command's transfer is absent or its data write
       has landed.
   * - No interrupt before its CQE
     - When an MSI-X write lands, the CQE it follows is not in flight.
   * - Tags never double-owned
     - A tag is released only when it is held, not parked, has no write in
       flight and no queued back-end request. Free tags equal credits plus
       SQEs on their way to the parser (invariant).
   * - No deadlock
     - An observer may stop the host's submissions, deletes and resets in any
       state outside a reset. The host keeps consuming CQEs and ringing heads. Every posted
       SQE must then be fetched and completed and every delete must finish,
       checked both by a liveness property and by Rumur's deadlock detection.
       During a reset every rule consumes a pending item and none produces one
       again, so a drain that cannot finish ends without enabled rules and is
       reported as a deadlock.

Rules for the RTL
~~~~~~~~~~~~~~~~~

#. A doorbell notification moves an idle SQ to queued only when the SQ is
   valid and its function is not in reset. Otherwise the SQ stays idle. It
   moves in service to rearm and leaves queued and rearm alone.
#. When a grant finishes, in service with entries left and rearm go to queued,
   both only when the SQ is valid and its function is not in reset. All other
   cases go to idle. A fetch done for an SQ that is idle or queued is an error.
#. A grant that finds the tail equal to the fetch pointer is legal. The fetch
   engine returns the grant's credits and reports no entries left.
#. The delete marker of an SQ is issued only when the arbiter reports the SQ
   idle and no tail doorbell or arbiter notification of the SQ is in flight.
#. A delete completes only after its marker has left the parser, the SQ's
   outstanding count is zero and the function is not in reset. A delete whose
   function enters reset does not respond before the reset has finished.
#. An SQE behind its SQ's delete marker, or a marker for an SQ that is not
   deleting, is an error.
#. Transfer requests and completions of one source reach the tag pool on one
   ordered queue. A transfer is admitted only when its tag is dispatched and
   no transfer is active, and is recorded active in the same step. A transfer
   request of a function in reset is answered with an aborted done and not
   admitted. A completion with a transfer active is held until the
   transfer's last write response.
#. A completion parks when the CQ is full or its park list is not empty.
   In reset, completions are released without a CQE and the park list is
   flushed.
#. The tag is released and the interrupt unit told only at the CQE's write
   response, and the MSI-X write is issued after that.
#. The drain finishes only when the park lists are flushed, the function holds
   no tags (credits taken at grants included), no host read or write is
   outstanding, no SQE or delete marker of the function is between the fetch
   engine and the parser, every SQ of the function is idle in the arbiter and
   no tail doorbell, arbiter notification or CQ head doorbell of the function
   is in flight.

Completion engine pipeline
--------------------------

Completions, CQ head doorbells, replay and flush are operations of one
pipeline. At most one operation enters per cycle and every operation passes
the stages R, C and W, so each RAM sees one read in R and one write in W per
cycle and fits ``ocn_ram_1r1w``. The pipeline has no stall.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Entry
     - Takes one operation among chain ops, flush ops, CQ head doorbells and
       completion requests. A completion request carries the tag and the qidx
       of its CQ.
   * - R
     - Reads the CQ word and the CQ head at qidx, and for a chain op the park
       link at its tag.
   * - C
     - Replaces what R read by the newer values of the operations ahead (see
       below). Samples the function's reset flag, decides as in the table
       below and forms the new CQ word.
   * - W
     - Writes the whole CQ word, the CQ head of a doorbell and the park link of
       an append. Issues the CQE as one beat, releases a tag that leaves
       without a CQE and pushes the next chain op.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - RAM
     - Size
     - Contents
   * - CQ word
     - 1088 × 39
     - tail, phase, park valid, park head tag, park tail tag, chain active
   * - CQ head
     - 1088 × 12
     - head, written only by head doorbell operations
   * - Park link
     - 4096 × 12
     - next tag in a park list
   * - Chain op queue
     - one entry per CQ, or fewer (below)
     - qidx and tag of the next chain op of each active chain

Tail and phase share the CQ word with the park list, because every operation
rewrites the word whole. They therefore have no RAM of their own.

C must see the result of every operation ahead of it. Two writes can be
missing from what R read: the write made by W in the cycle of the read, and
the write of the operation in W while the reader is in C. The first is taken
from a bypass at the read or from a register of the last write, the second is
forwarded from W. Both are qualified by an equal qidx for the CQ word and the
CQ head, and by the popped tag equal to the written link address for the park
link. No other stall or bypass is needed.

Any ready operation may enter, and the model checks every order, so the entry
priority is free as long as no source starves. The next chain op never waits
for space in W. Either the chain op queue holds one entry per CQ, or a head
doorbell or flush op enters only while the active chains, plus those that the
operations in flight may start, are fewer than the queue depth.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Operation
     - Condition, after forwarding
     - Result
   * - Completion
     - function in reset
     - tag released without a CQE
   * - Completion
     - CQ full or park valid
     - appended to the park list (link of the park tail, or a new list)
   * - Completion
     - otherwise
     - CQE at tail with phase, tail advances and phase flips at the wrap
   * - Head doorbell
     - new head between old head and tail
     - head written. When the function is not in reset, the list is valid, no
       chain is active and the CQ is not full with the new head, chain active
       is set and a chain op for the park head is pushed.
   * - Chain op
     - tag is the park head and chain active is set (assertion)
     - in reset the tag is released, else when the CQ is full chain active
       clears and the chain stops, else the CQE is written. A released or
       written tag is popped, and the chain continues with the next tag or
       clears chain active when the list is empty.
   * - Flush op
     - park valid and no chain active
     - chain active is set and a chain op for the park head is pushed

The next chain op is pushed in W, so a chain pops at most one entry every
three cycles. At reset start a walker issues one
flush op for each CQ of the function. The flush is done when the walker has
issued its last op, that op has left W and the function's chain count is zero.
The chain count is a per-function counter raised when chain active is set and
lowered when it clears. An operation past C when the reset flag rises finishes
as decided. The RTL carries the model's invariants as assertions: a chain op's
tag is the park head, chain active implies park valid, at most one chain op
per CQ is pending, and the chain count equals the number of chain bits set.

The model holds two CQs of three entries and three tags. The host consumes
CQEs and rings its head after one or two of them. Every CQ position is kept
relative to the host's head, so the model turns the CQ by one slot when the
host consumes, and tags and CQs are symmetric. The checks are: no CQE slot is
written twice before the host consumed it, the phase of every CQE is the one
the host expects at that slot, no CQ tail passes the host's head, CQEs of a
CQ leave in the order their completions entered the pipeline, a tag leaves
exactly once (CQE or release in reset), and the chain count matches the chain
bits. An observer may stop new completions and resets, after which every
completion must leave, or Rumur reports a deadlock.

Counterexamples
---------------

The first complete runs of the message model, before rules 1, 4, 5 and 10 had
their present form, failed with the cases below. Each of those rules was
decided by the case found.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - ID
     - Case
     - Decision
   * - M1
     - CC.EN cleared right after an SQ tail doorbell. The drain saw no tags and
       no host traffic and finished while the doorbell was still on its way to
       the fetch engine, which would store the stale tail in the re-created SQ.
     - The drain waits for the doorbell paths (rule 10).
   * - M2
     - An SQ delete, then CC.EN cleared. The drain waited only for host reads
       and finished while the delete marker was between fetch engine and
       parser. The marker then reached a valid SQ.
     - The drain waits until no SQE and no marker of the function is on the
       way to the parser (rule 10).
   * - M3
     - A doorbell notification reached the arbiter after the reset started and
       moved the SQ from idle to queued. No grant is given in reset, so the SQ
       never became idle and the drain hung.
     - A notification leaves an SQ of a function in reset idle (rule 1).
   * - M4
     - A notification was in flight when the SQ delete started. The arbiter
       reported idle, the marker passed, the delete finished, and the
       notification then linked the deleted SQ into a ready list.
     - Notifications for a deleting or invalid SQ are ignored, and the marker
       waits until no doorbell of the SQ is in flight (rules 1 and 4).
   * - M5
     - CC.EN cleared while an SQ delete was in progress. The fetched SQE
       was dropped by the reset, the count reached zero and the delete
       responded as if every fetched SQE had its CQE.
     - No delete responds while its function is in reset (rule 5).

Each of the other rules was then removed from a copy of the final message
model, one at a time, to confirm that the model catches its absence.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - ID
     - Rule removed
     - Result
   * - R1
     - completion and transfer request on separate queues
     - tag released with its transfer request still queued (CQE before data)
   * - R2
     - MSI-X issued with the CQE instead of after its write response
     - interrupt visible before its CQE
   * - R3
     - completion not held while the transfer is active
     - tag released with its data write in flight (CQE before data)
   * - R4
     - no park when the CQ is full
     - CQ tail passes the host's head
   * - R5
     - no park flush in reset
     - deadlock (reset hangs)
   * - R6
     - deleting SQ sent back to queued when its fetch finishes
     - deadlock (delete waits for idle)
   * - R7
     - delete marker issued before the arbiter reports idle
     - delete done with the SQ in the arbiter
   * - R8
     - doorbell in service does not rearm
     - deadlock (posted SQE never fetched)
   * - R9
     - entries left ignored when a grant finishes
     - deadlock (posted SQE never fetched)
   * - R10
     - SQEs of a deleting SQ dropped
     - fetched SQE without a CQE at delete
   * - R11
     - delete does not wait for the outstanding count
     - fetched SQE without a CQE at delete
   * - R12
     - no replay after a head doorbell
     - deadlock (parked completion never posted)

Removing rules 1, 4, 5 and 10 in the same way finds M1 to M5 again.

The pipeline model passed with the stage rules above on its first complete
run. Each rule was then removed from a copy, one at a time, and every removal
gives a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - ID
     - Rule removed
     - Counterexample
   * - P1
     - the write made in the cycle of the read
     - Two completions for one CQ enter two cycles apart. The second reads the
       tail in the cycle the first writes it, gets the old tail and writes the
       same CQE slot again.
   * - P2
     - forwarding of the CQ word from W
     - Two completions for one CQ in consecutive cycles. The second uses the
       tail from before the first and passes the host's head.
   * - P3
     - forwarding of the park link from W
     - A completion appends to a one-entry park list in the cycle the chain op
       popping that entry is in C. The pop reads the link before it is
       written.
   * - P4
     - qidx compare on forwarding
     - A head doorbell takes another CQ's word and fails its range check.
   * - P5
     - forwarding of the CQ head from W
     - The CQ is full, the host consumes both CQEs and rings once, and a
       completion for that CQ enters right behind the doorbell. It checks the
       old head, parks into an empty list, and the doorbell had found no list
       to replay, so the completion waits forever.
   * - P6
     - park also when the list is not empty
     - A completion arriving during a replay, with room in the CQ, is written
       ahead of older parked completions.
   * - P7
     - one chain per CQ
     - A second head doorbell starts a second chain, and two chain ops for one
       CQ are pending.
   * - P8
     - chain start on a head doorbell
     - Parked completions wait forever.
   * - P9
     - flush walk
     - The reset hangs on parked completions.
   * - P10
     - full check in a chain op
     - The chain writes past the host's head.
   * - P11
     - release of completions in reset
     - A completion parks after the walk has passed and the reset hangs.
   * - P12
     - clearing chain active when the list empties
     - Later head doorbells never start a chain.

What the models leave out
-------------------------

The message model leaves out:

- More than one function, FLR, isolation and the flush marker to the back end.
  The back end completes every tag anyway.
- Arbitration order, weights and bursts above one. A grant fetches one SQE,
  and any queued SQ may be granted. Fetch-read slots and output-queue credits
  are not modeled.
- SQ positions, SQHD and CQE contents. SQ entries are counted and CQ positions
  count from the host's head, so phase is checked only by the pipeline model.
- PRP and SGL, H2B transfers, more than one transfer per command and host
  errors.
- The rejected or aborted done to the back end and the dropping of queued
  transfers in reset. An admitted transfer's write is issued at once and
  finishes during a reset.
- Coalescing and masking. At most one MSI-X write is in flight, and a CQE
  posted meanwhile gets no write of its own.
- Invalid doorbells, abort, admin queues, CQ delete and more than one SQ
  delete at a time.
- Host activity other than consuming CQEs while CC.EN is clear.

The pipeline model leaves out:

- CQE contents, SQ head, the CQ static context and the interrupt unit.
- The CQE write response. The tag of a CQE is released in W.
- CQ create as a pipeline operation, since both CQs are created with the
  pipeline empty, and invalid head doorbells.
- More than one function, and completion requests arriving during a reset.
  Those queued before the reset still enter.
- Host activity while CC.EN is clear, and a host lag of more than one CQE.
- The entry priority, since any ready operation may enter, and a chain op
  queue smaller than one entry per CQ.

Results
-------

Both models were run with the commands above on the 8-core build machine
shared with other jobs (load average about 6), two threads each.

.. list-table::
   :header-rows: 1
   :widths: 22 26 14 12 12 14

   * - Model
     - Size
     - States
     - State bits
     - Run time
     - Result
   * - ``ocn_queue_msg.m``
     - 2 SQs (3 and 2 entries), 1 CQ of 3, 2 tags
     - 7,447,283
     - 115
     - 168 s
     - no error
   * - ``ocn_cpl_pipe.m``
     - 2 CQs of 3, 3 tags
     - 9,369,455
     - 193
     - 132 s
     - no error

Run time includes generation and compilation (about 9 s). The pipeline model
was also run once with the property ``liveness "every completion leaves once
the host stops" !watch;`` added. It passed in 196 s and is left out of the
committed model to keep the run short.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - For
     - Level
     - Test
   * - M1
     - top level
     - Write an SQ tail doorbell and clear CC.EN in the next cycle. After
       CSTS.RDY clears, set CC.EN, re-create the queues and ring a new tail.
       Only the new SQEs are fetched.
   * - M2
     - top level
     - Delete an SQ with fetches in flight and clear CC.EN in the cycle after
       the delete request. Re-enable, re-create the SQ with the same QID and
       ring it. Its commands complete normally.
   * - M3
     - fetch arbiter unit
     - Deliver a doorbell notification in the cycle after the function's reset
       flag rises. The SQ stays idle and the idle report comes.
   * - M4
     - fetch arbiter unit
     - Ring an SQ and delete it in the next cycle, then re-create it and ring
       its neighbours. Every queued SQ is fetched and the deleted one is not.
   * - M5
     - top level
     - Delete an SQ with commands fetched and clear CC.EN before the delete
       responds. No delete response comes before CSTS.RDY clears.
   * - R1, R3
     - top level
     - Back-end model sends each completion right behind its transfer request.
       No CQE is seen before its data write response.
   * - R2
     - top level
     - Delay CQE write responses by random amounts. No MSI-X write is issued
       before the write response of its CQE.
   * - R4, R12
     - top level
     - A CQ shared by two SQs fills while the host lags one slot. Parked
       completions post after each head doorbell.
   * - R5, P9, P11
     - top level
     - Controller reset with a full CQ holding parked completions and more
       completions arriving during the walk. The reset finishes and no CQE of
       the function is written after the walk.
   * - R6, R7
     - fetch arbiter unit
     - Delete an SQ while it is in service and while it is queued. It goes
       idle and the marker follows its last fetched SQE.
   * - R8, R9
     - SQE fetch unit
     - Ring an SQ while its grant is in service, and with more entries posted
       than the grant fetches. Every posted SQE is fetched.
   * - R10, R11
     - top level
     - SQ delete with fetches in flight and commands at the back end. Every
       fetched SQE gets one CQE, aborted for those parsed after the delete.
   * - P1, P2
     - completion unit
     - Completions for one CQ in consecutive cycles and every other cycle.
       CQE slots and phases match the model.
   * - P3
     - completion unit
     - One parked completion, a head doorbell, and a completion for the same
       CQ timed to append while the chain op pops. CQEs leave in order.
   * - P4
     - completion unit
     - Completions and head doorbells of two CQs alternating cycle by cycle.
   * - P5
     - completion unit
     - Full CQ, host consumes two CQEs and rings once, a completion for that
       CQ in the next cycle. The completion posts without another doorbell.
   * - P6
     - completion unit
     - A completion arrives during a replay while the CQ has room. It posts
       after every older parked completion.
   * - P7
     - completion unit
     - Two head doorbells for one CQ back to back with completions parked.
       One chain runs.
   * - P8, P10, P12
     - completion unit
     - Three parked completions replayed by single-slot head doorbells, the
       list emptied and filled again, then replayed again.
