Microarchitecture
=================

The block is split into the units below. Every unit runs on ``i_clk`` with the
synchronous active-low reset ``i_rst_n``. Types come from ``ocn_pkg``. Units with
per-function state take the parameter ``FUNCS``, which the top level sets to
``NUM_FUNC`` or, with ``VIRT_EN`` = 0, to 1.

Units
-----

=================  ===========================================================
Module             Role
=================  ===========================================================
``ocn_regs``       BAR0 slave, per-function registers, CC/CSTS, doorbell checks
``ocn_qctx``       SQ and CQ static contexts, resource table, create and delete
``ocn_fetch_arb``  SQ ready state and lists, function DRR, NVMe arbitration, credits
``ocn_sqe_fetch``  SQ tail and fetch pointer, SQE reads in order
``ocn_cmd_parse``  command checks, attribute and namespace tables, abort table
``ocn_tag_pool``   tags, tag contexts, tag event pipeline, transfer admission
``ocn_prp``        PRP translation of chunks into host segments
``ocn_sgl``        SGL translation of chunks into host segments
``ocn_dma``        transfer lists, byte DRR, chunking, H2B and B2H pipes
``ocn_pi``         protection information insert, strip and check
``ocn_cpl``        CQ pointers, CQE build and write, park lists
``ocn_intr``       MSI-X table and PBA, coalescing, MSI-X writes
``ocn_rst_err``    controller reset and FLR drain, fatal status
``ocn_host_rd``    host read slots, reorder RAM, per-client delivery
``ocn_host_wr``    host write arbitration, write slots, B routing
``ocn_buf_axi``    buffer reads and writes
``ocn_fw_if``      firmware queues, control request routing, event hub
``ocn_be_if``      back-end queues
=================  ===========================================================

With ``SGL_EN`` = 0 the SGL engine is not instantiated, the data mover has no
SGL queues and the parser refuses PSDT 01b. With ``PI_EN`` = 0 the PI unit
and the PI setup queues are not instantiated, each pipe has a register stage
in place of the PI unit, and the parser refuses namespace formats with PI.

A flop in ``ocn_top`` sets at the first edge that samples ``i_rst_n`` high.
Until it is set, the valid of each input handshake below is masked and its
ready is held low: BAR AW, W and AR, the firmware control and transfer
queues, the back-end transfer queue, and the R and B channels of the host and
buffer ports.

Channel conventions
-------------------

A channel named ``x`` carrying type ``t`` appears on its producer as
``o_x_valid``, ``i_x_ready`` and ``o_x`` and on its consumer as ``i_x_valid``,
``o_x_ready`` and ``i_x``. A transfer happens in a cycle where valid and ready
are both high. Once valid is asserted, it and the payload hold until the
transfer. A channel marked *pulse* has no ready and must be accepted in every
cycle. Ready never depends on valid combinationally within the consumer.

A *lookup* port named ``x`` has the requester drive ``o_x_rd_valid`` and the
key (``o_x_rd_qidx`` or ``o_x_rd_tag``). The owner returns ``i_x_rd_data``
exactly ``LOOKUP_LAT`` cycles later, with no back-pressure. The owner serves
one lookup per cycle on every lookup port, because each port has its own RAM
replica or read port.

A *level* export is a registered array indexed by function or queue.

Channels
--------

=====================  ==============  ===============  ====================  ========
Channel                Producer        Consumer         Type                  Kind
=====================  ==============  ===============  ====================  ========
``sq_db``              regs            sqe_fetch        ``sq_db_t``           stream
``cq_db``              regs            cpl              ``cq_db_t``           stream
``sq_notify``          sqe_fetch       fetch_arb        ``qidx_t``            stream
``grant``              fetch_arb       sqe_fetch        ``grant_t``           stream
``grant_done``         sqe_fetch       fetch_arb        ``grant_done_t``      stream
``fetch_slot_free``    sqe_fetch       fetch_arb        ``func_t``            pulse
``sqe``                sqe_fetch       cmd_parse        ``sqe_msg_t``         stream
``sq_head``            sqe_fetch       cpl              ``sq_head_t``         stream
``fetch_fatal``        sqe_fetch       rst_err          ``func_t``            pulse
``fetch_rd``           sqe_fetch       host_rd          ``host_req_t``        stream
``fetch_rdata``        host_rd         sqe_fetch        ``rd_beat_t``         stream
``fetch_sent``         host_rd         sqe_fetch        ``logic`` (dropped)   pulse
``sq_ctx`` lookup      sqe_fetch       qctx             ``sq_ctx_t``          lookup
``db_ctx`` lookup      regs            qctx             ``db_ctx_t``          lookup
``cq_ctx`` lookup      cpl             qctx             ``cq_ctx_t``          lookup
``qbcast``             qctx            fetch_arb,       ``qbcast_t``          stream
                                       sqe_fetch,
                                       cmd_parse,
                                       tag_pool, cpl
``sq_idle``            fetch_arb       qctx             ``qidx_t``            pulse
``del_mark``           qctx            sqe_fetch        ``qidx_t``            stream
``del_passed``         cmd_parse       qctx             ``qidx_t``            pulse
``sq_outst`` lookup    qctx            tag_pool         ``logic`` (zero)      lookup
``adm_create``         regs            qctx             ``ctl_req_t``         stream
``adm_create_rsp``     qctx            regs             ``ctl_rsp_t``         pulse
``tag_free``           tag_pool        fetch_arb        ``tag_free_t``        pulse
``adm_pop``            fw_if           fetch_arb        none                  pulse
``io_pop``             be_if           fetch_arb        none                  pulse
``oq_ret``             cmd_parse       fetch_arb        ``logic`` (admin)     pulse
``free_tag``           tag_pool        cmd_parse        ``tag_t``             stream
``tag_alloc``          cmd_parse       tag_pool         ``tag_alloc_t``       stream
``adm_cmd``            cmd_parse       fw_if            ``adm_cmd_t``         stream
``be_cmd``             cmd_parse       be_if            ``be_cmd_t``          stream
``fmark``              rst_err         cmd_parse        ``func_t``            stream
``fw_xfer``            fw_if           tag_pool         ``xfer_msg_t``        stream
``be_xfer``            be_if           tag_pool         ``xfer_msg_t``        stream
``fw_done``            tag_pool        fw_if            ``xfer_done_t``       stream
``be_done``            tag_pool        be_if            ``xfer_done_t``       stream
``xfer``               tag_pool        dma              ``xfer_t``            stream
``xfer_end``           dma             tag_pool         ``xfer_end_t``        stream
``cmd_ctx`` lookup     dma             tag_pool         ``tag_cmd_ctx_t``     lookup
``cpl_req``            tag_pool        cpl              ``cpl_req_t``         stream
``cpl_release``        cpl             tag_pool         ``cpl_release_t``     stream
``prp_chunk``          dma             prp              ``chunk_t``           stream
``prp_seg``            prp             dma              ``host_seg_t``        stream
``sgl_chunk``          dma             sgl              ``chunk_t``           stream
``sgl_seg``            sgl             dma              ``host_seg_t``        stream
``prp_list_rd``        prp             host_rd          ``host_req_t``        stream
``sgl_list_rd``        sgl             host_rd          ``host_req_t``        stream
``prp_list_rdata``     host_rd         prp              ``rd_beat_t``         stream
``sgl_list_rdata``     host_rd         sgl              ``rd_beat_t``         stream
``data_rd``            dma             host_rd          ``host_req_t``        stream
``data_rdata``         host_rd         dma              ``rd_beat_t``         stream
``data_aw``            dma             host_wr          ``host_req_t``        stream
``data_w``             dma             host_wr          ``wr_beat_t``         stream
``data_b``             host_wr         dma              ``logic`` (error)     stream
``cqe_aw``             cpl             host_wr          ``host_req_t``        stream
``cqe_w``              cpl             host_wr          ``wr_beat_t``         stream
``cqe_b``              host_wr         cpl              ``logic`` (error)     stream
``msix_aw``            intr            host_wr          ``host_req_t``        stream
``msix_w``             intr            host_wr          ``wr_beat_t``         stream
``msix_b``             host_wr         intr             ``logic`` (error)     stream
``buf_rd``             dma             buf_axi          ``buf_req_t``         stream
``buf_rdata``          buf_axi         dma              ``rd_beat_t``         stream
``buf_wr``             dma             buf_axi          ``buf_req_t``         stream
``buf_wdata``          dma             buf_axi          ``wr_beat_t``         stream
``buf_b``              buf_axi         dma              ``logic`` (error)     stream
``intr_evt``           cpl             intr             ``intr_evt_t``        stream
``msix_acc``           regs            intr             ``msix_acc_t``        stream
``msix_rsp``           intr            regs             ``logic [63:0]``      pulse
``<unit>_evt``         regs, cpl,      fw_if            ``evt_t``             stream
                       tag_pool,
                       intr, rst_err
``<unit>_ctl``         fw_if           each unit        ``ctl_req_t``         stream
``<unit>_ctl_rsp``     each unit       fw_if            ``ctl_rsp_t``         stream
``crst_req``           regs            rst_err          ``func_rst_req_t``    stream
``rst_done``           rst_err         regs             ``func_rst_req_t``    pulse
``cpl_flush``          rst_err         cpl              ``func_t``            stream
``cpl_flush_done``     cpl             rst_err          ``func_t``            pulse
``q_inval``            rst_err         qctx             ``func_t``            stream
``q_inval_done``       qctx            rst_err          ``func_t``            pulse
``intr_clear``         rst_err         intr             ``func_rst_req_t``    stream
``intr_clear_done``    intr            rst_err          ``func_t``            pulse
``cpl_fatal``          cpl             rst_err          ``func_t``            pulse
``db_pass``            regs            db_track         ``logic [1:0]``,      pulse
                                                        ``func_t``
``cq_db_taken``        cpl             db_track         none                  pulse
``cqe_w_sent``         host_wr         cpl              none                  pulse
``intr_push``          cpl             intr             ``func_t``            pulse
=====================  ==============  ===============  ====================  ========

Host port clients issue bursts that the port can put on AXI as they are: at
most 512 bytes, not crossing a 512-byte boundary. A buffer request may cover
a whole chunk, and ``ocn_buf_axi`` splits it into bursts. Read data returns to
each client in that client's issue order as whole 32-byte beats of the bursts'
aligned address range, so the client drops the lanes outside its bytes. Write
responses return to each client in its issue order. A write client presents a
burst's W beats after its AW request is accepted, and the port may refuse the
AW until it can stream the beats.

The ``qbcast`` broadcast is taken by all five owners in the same cycle, and
its ready is the AND of their readies.

The ``db_ctx`` lookup returns ``db_ctx_t`` from ``ocn_pkg`` for the
looked-up qidx: ``{sq_valid, sq_deleting, sq_size_m1, cq_valid,
cq_size_m1}``.

A chunk sent on ``prp_chunk`` or ``sgl_chunk`` comes back as host segments on
``prp_seg`` or ``sgl_seg``. The segments of one chunk come back to back and in
order, and the last has ``last`` set. Different chunks may finish out of
order. An error is reported as a single final segment with ``err`` and
``last`` set, the status, and the untranslated remaining length of the chunk.
``chunk_t.first`` marks the first chunk of a transfer, for which the engine
walks again from PRP2 or SGL1, and ``chunk_t.last`` marks the last one, which
frees the transfer's cursor slot. Bit 4 of the chunk id is the direction, so
each direction has 16 ids.

Control requests are routed by ``ocn_fw_if`` to their unit by opcode:

======================================================  =================
Operation                                               Unit
======================================================  =================
SQ and CQ create and delete, function ranges            ``ocn_qctx``
tag partition, fetch weight, arbitration, fetch limit   ``ocn_fetch_arb``
namespace format and attach, opcode attributes          ``ocn_cmd_parse``
abort (request)                                         ``ocn_sqe_fetch``
abort (response)                                        ``ocn_cmd_parse``
DMA weight                                              ``ocn_dma``
vector coalescing, tick                                 ``ocn_intr``
host limits                                             ``ocn_host_rd``
FLR                                                     ``ocn_rst_err``
shutdown status                                         ``ocn_regs``
event rearm                                             ``ocn_fw_if``
======================================================  =================

``ocn_fw_if`` answers ``CR_INVALID`` itself for ``CTL_ADMIN_CREATE``, for
unknown opcodes, and for requests naming a function at or above ``FUNCS``.
The four operations that ignore the function (``CTL_NS_FORMAT``,
``CTL_OPCODE_ATTR``, ``CTL_HOST_LIMITS`` and ``CTL_TICK``) are routed
whatever function they name.

Levels
------

==========================  =========  ========================  =============================================
Export                      Owner      Readers                   Meaning
==========================  =========  ========================  =============================================
``func_cfg[FUNCS]``         regs       fetch_arb, cmd_parse      ``func_cfg_t``: enabled, CC.MPS, CC.AMS
``func_res[FUNCS]``         qctx       regs, sqe_fetch, cpl,     ``func_res_t``: queue and vector ranges
                                       intr
``sq_deleting[NUM_QSLOT]``  qctx       cmd_parse, regs           SQ delete in progress
``func_rst[FUNCS]``         rst_err    regs, qctx, fetch_arb,    function in controller reset or FLR
                                       sqe_fetch, cmd_parse,
                                       tag_pool, dma, prp, cpl,
                                       intr, host_rd, host_wr
``func_flr[FUNCS]``         rst_err    regs                      FLR in progress (BAR reads of the function
                                                                 taken in it return zero and its writes
                                                                 are dropped)
``func_cfs[FUNCS]``         rst_err    regs                      CSTS.CFS
``tags_zero[FUNCS]``        tag_pool   rst_err                   function holds no tag
``rd_idle[FUNCS]``          host_rd    rst_err                   no host read outstanding for the function
``wr_idle[FUNCS]``          host_wr    rst_err                   no host write outstanding for the function
``dma_idle[FUNCS]``         dma        rst_err                   no transfer queued or active for the function
``credit_idle[FUNCS]``      fetch_arb  rst_err                   no tag credit taken at a grant is held
``db_idle[FUNCS]``          db_track   rst_err                   no doorbell of the function in flight
``bar_wait[FUNCS]``         regs       rst_err                   a BAR beat taken before the reset of the
                                                                 function is still in ``ocn_regs``
``sq_db_inflight``          db_track   qctx                      tail doorbells in flight, all functions
==========================  =========  ========================  =============================================

The completion engine reads the function ranges for the flush walk of a
function in reset. The tag pool answers a transfer request of a function in
reset with ``XD_ABORT``. It looks up the reset in stage 2, so a transfer
admitted in the cycles before the reset starts can reach a scheduler after
the start, behind stage 4, the transfer queue and the data mover's input
register. The scheduler links it like any other transfer, and the drain of
the function ends it with ``XD_ABORT``.

Reset drain
~~~~~~~~~~~

``ocn_rst_err`` leaves the drain step once ``tags_zero``, ``rd_idle``,
``wr_idle``, ``dma_idle``, ``fetch_idle``, ``credit_idle`` and ``db_idle``
of the function are all high and ``bar_wait`` is low. The interrupt clear
request and the end of the drain also wait for ``bar_wait`` to be low,
because an FLR that takes over a controller reset after its drain step may
still find beats of the controller reset in ``ocn_regs``. ``fetch_idle``
from ``ocn_fetch_arb`` is high while no SQ of the function is in service
(granted, with its grant done not yet handled). The queue walk in ``ocn_qctx`` then waits until every SQ
delete of the function has finished, which also means that its delete
marker has left the parser. A delete that finishes while its function is in
reset is not answered at once. Its response is queued and sent once
``func_rst`` of the function is low again. The interrupt clear step ends
only when the function has no MSI-X write owed or queued in ``ocn_intr`` or
awaiting its response.

``credit_idle`` is high while the function holds no tag credit in the
arbiter. A credit is taken at the grant and comes back either unused with
the grant done or on ``tag_free`` when the tag is released, which for an SQE
dropped by the parser follows at once. The level therefore covers every SQE
of the function from its grant, through a fetch read still queued in
``ocn_sqe_fetch`` or ``ocn_host_rd`` and the reorder RAM, to the parser.

``db_idle`` comes from ``ocn_rst_db_track``, which counts per function the
doorbells that ``ocn_regs_db`` has forwarded and that are not yet consumed.
A tail doorbell counts until the arbiter takes its notify, a head doorbell
until ``ocn_cpl`` issues it into its pipeline. Both paths keep doorbell
order, so the tracker keeps the function of each doorbell in an order queue
of 16 per path and needs no function on the consumer side. ``ocn_regs_db``
drops a doorbell whose function is in reset at the point where it would be
forwarded, so the count of a function in reset only falls.

``fetch_fatal`` and ``cpl_fatal`` also carry the local QID of the SQ or CQ. An
``EVT_FATAL`` still pending keeps the QID of the first error behind it.

A controller reset request from ``ocn_regs`` waits while its function is in
reset, and the end of that reset clears it. A request raised during an FLR
(an enable cut short by clearing CC.EN, answered during the FLR) is
therefore absorbed by the FLR and never reaches ``ocn_rst_err`` in or after
the FLR's last cycle.

SQ delete
~~~~~~~~~

An SQ delete waits in ``ocn_qctx_del`` for the arbiter's idle report, then
for its delete marker. The marker must follow every tail doorbell of the SQ
that passed the register checks. ``ocn_regs_db`` forwards no tail doorbell
of an SQ whose ``sq_deleting`` bit is set, and it checks the current bit as
well as the looked-up one, which is a cycle old. When an idle SQ enters the
marker stage, the stage loads ``sq_db_inflight``, the occupancy of the tail
path's order queue in ``ocn_rst_db_track``, and counts down one for each
notify the arbiter takes. The path keeps doorbell order, so once the count
is zero every doorbell of the SQ has been stored and notified, and the
marker goes. Doorbells of other SQs are never held, and the wait is at most
the 16 doorbells of the path. The parser asserts that no SQE of an SQ
follows its marker until the delete ends, and that every marker is for an
SQ being deleted.

Unit details
------------

Registers and event hub
~~~~~~~~~~~~~~~~~~~~~~~

``ocn_regs`` takes one BAR beat per cycle into two stages. Stage 1 decodes
the region and reads the admin queue RAM, and stage 2 applies the beat to the
register state of its function. A beat enters only while every queue it may
fill has room for it and the beats ahead, so no beat stalls inside the
stages. These queues are the B and R queues, the admin create and MSI-X
queues, and the forwarded doorbell queues of ``ocn_regs_db``. Events take no
part in this check. A beat of a function at or above ``FUNCS`` reads no RAM
and indexes no per-function input, and it reads zero.

Each AW and AR entry of ``ocn_regs_bar`` records at its handshake whether
``func_flr`` of its function was high, and whether the function was in
reset (``func_rst``, or CC.EN cleared and the controller reset not yet
ended). Each W entry records both vectors whole, because its function is
known only once its address is. A write takes the state at the later of its
two handshakes. Stage 2 blocks a beat by the FLR state it carries, so a beat
taken before an FLR reaches ``ocn_regs`` is handled as before the FLR even
while it waits behind a full B or R queue. A doorbell or CC write that
carries a reset is ignored, so a CC write taken during a controller reset
stays ignored when the reset ends before the write reaches stage 2. A reset
that starts after a beat's handshake is seen through the controller state,
which every earlier beat has already passed.

The carried state alone does not cover a beat that waits past the end of
the reset, because the registers it should see have been reset by then.
``ocn_regs`` therefore raises ``bar_wait`` of a function in reset while it
holds a beat of that function carrying the state from before the start
(outside FLR for an FLR, outside reset for a controller reset). The beats
looked at are both entries of the AW and AR skids, stages 1 and 2, and the
MSI-X queue towards ``ocn_intr``. The second skid entries are mirrored in
``ocn_regs_bar``, since the skid shows only its head. A write counts only
once some W data of the function taken outside the reset waits as well,
because data taken inside the reset makes the beat one of the reset. Every
queued MSI-X access of the function counts for an FLR, so each one reaches
``ocn_intr`` before the clear request of the FLR. An admin queue create still
unanswered counts for an FLR as well, so that the queue walk removes the
queues an enable from such a beat has made. Only a bounded number of beats
carries the old state, so new traffic of the function cannot hold the drain.
The level is registered, and the drain reaches its drain step at least four
cycles after the start, which covers a beat taken in the cycle of the start.

``ocn_regs_db`` holds a refused doorbell as one pending event per function
and queue type, with its info in a RAM of ``FUNCS`` words per type. A
refusal that meets a pending event of its function and type is dropped.
Unless firmware rearms the type in between, the hub would drop it as well,
because the pending event disarms the type when it reaches the hub. The
pending events of each type leave round robin over the functions.

The event hub of ``ocn_fw_if`` takes one event per cycle, round robin over
its five sources and the local control requests, and never waits on the
firmware event port. Stage 0 applies the arm state. An event of an armed
type disarms it and is made pending for its function and type in stage 1,
with its info in a RAM of ``FUNCS`` x 8 words. The info is written in stage
2 from registers, because the lane masks of the RAM macros are nets of 32
pins. There are at most ``FUNCS`` x 7 pending events. They leave through a
2-entry output queue, round robin over the functions with an event pending
and then over the types of the picked function. The entry in stage 1 is left
out of the pick, because its info is not written yet, and a read that meets
the stage 2 write of its entry takes the info from that write. A rearm sent
before firmware has taken the event of its type arms the type while the
event is still pending. The next event of that type is then merged into the
pending one. An error type is dropped, a kept type replaces the pending
info, and the type is disarmed in both cases. A local request enters the hub
only while the local response queue has room for it.

An event of a kept type (CC change, reset done) that meets a disarmed type
is held for the rearm, and the latest CC value of each function is kept in
a RAM of ``FUNCS`` words. Its write is registered for the same reason as
the pending info, and a rearm in the cycle after the keep takes the value
from that register.

Fetch arbiter and SQE fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An admin grant always takes its tag from the admin-only pool of 6 per
function. An I/O grant is sized to the credits available. The arbiter picks
at most every other cycle, and one function at most once every 4 cycles. The
DRR refill waits until no grant is in service, and while no function can
be granted it also waits for every function with SQs queued to have used up
its deficit.

Under weighted round robin each class of a function keeps a signed credit in
SQEs. A grant is charged its full count at the pick, and the SQEs it did not
fetch are refunded when its grant done returns, one cycle after the list
unit reports it, to the class credit. The function's deficit gets them
back at its next refill.
Classes with an SQ queued and credit left are served high first. When no
queued class has credit left, every class gets its weight (HPW + 1, MPW + 1
or LPW + 1) added in one step,
and a class with no SQ queued is capped at twice its weight. A class that
overdraws by part of a burst sits out refills until the debt is paid, so the
class shares hold in SQEs fetched whatever the burst and however short the
SQs run.

An urgent SQ is off its list from its pick to its grant done, so the urgent
list can be empty while the SQ still has entries. A function that has picked
its urgent list therefore offers no weighted class until it has no grant in
service. Its weighted classes wait for the urgent SQ to be drained, and for
one service time after its last grant, while other functions go on.

The ready lists are kept by ``ocn_fetch_arb_list``, whose words sit in RAM
behind ``ocn_fetch_arb_list_store``. Only the SQ valid flags and the
non-empty flag of each list are flops, because reset must clear them.

.. list-table:: Ready list storage
   :header-rows: 1
   :widths: 22 22 56

   * - Store
     - Words
     - Contents
   * - metadata
     - one per SQ
     - function and class, written at create
   * - ready word
     - one per SQ
     - ready state, deleting flag and the list the SQ is queued on, rewritten
       whole by every operation on the SQ
   * - next, previous
     - one per SQ
     - links of the doubly linked lists
   * - list ends
     - 8 per function
     - head and tail of each list, rewritten whole by the operation that
       moves either
   * - valid, non-empty
     - flops
     - an invalid SQ is treated as idle, whatever its ready word holds

Operations pass through three stages, one operation per stage. The read
stage takes a pop from the selector, which always wins, or else a queue
broadcast, or else a grant done or a notify in turn. A pop reads the ends of
its list there, and every other operation reads the metadata, the ready word
and the valid flag of its SQ. In the lookup stage a pop is granted when its
list is still non-empty and its function is not in reset, and it reads the
next link of the head. Every other operation decides its ready state change
in the lookup stage, reads the ends of the list it joins or leaves and the
links of its SQ, and sets the non-empty flag when it appends to an empty
list. The write stage makes the list and link changes and rewrites the
ready word. Grants, every credit return and the end of a grant's service
leave from the lookup stage, one cycle after the list unit takes the pop or
grant done. The count of grants in service of each function therefore falls
in the cycle of the refund, and neither the selector's refill nor the reset
drain waits for the write stage. The idle report of a deleting SQ leaves
from the write stage.

Each read is used a cycle later, so the lookup stage replays over the SQ
words the write made in the read cycle and the write being made now. Both
are registered values, so operations on one SQ can follow each other in
consecutive cycles. The list ends are replayed from the write made in the
read cycle. The next and previous link RAMs are written one cycle after the
write stage, because their address is a list end chosen late in that stage
and drives the row and lane mask pins of every macro bank, so a link read
takes the pending write and the write before it when either hits its SQ.

Pops read the list ends a stage earlier than the other operations. A pop
therefore may not follow another operation by one cycle, and the list unit
holds the selector's picks in every cycle in which it starts an operation
other than a pop. After three such operations in a row it leaves one cycle
free, so a stream of doorbells cannot stop the grants. An unloaded notify is
granted 7 cycles after it enters the arbiter. A pop clears the non-empty
flag in the lookup stage, the cycle in which it is granted, so the flag is
current again before the selector's lock of the picked function ends.

Credits handed back by the list unit (the unused part of a grant, or a pop
that found its list changed) are registered in the credit unit and counted
one cycle after the list unit reports them, so the counts of tags, fetch
slots and queue space stay high for that cycle.

The SQE fetch engine registers each operation it issues in stage 0, which
drives the SQ context lookup and reads the tail and fetch pointer RAMs, so
the lookup port is driven from flops. An operation waits at issue while
stage 0 holds one for the same SQ.

The tail RAM is written one cycle after the doorbell or queue reset is
accepted, because the lane mask of the register file macro is too heavy a
load to follow the issue decision in the same cycle. Stage 1 forwards both
the write in that register and the write before it. A grant issued in the
cycle before a doorbell is accepted, or in any later cycle, therefore reads
the new tail, and one issued two cycles before reads the old tail. The
notify of the doorbell is queued in the cycle it is accepted, so the
delayed write adds no cycle to the doorbell path.

A fetch read leaves the host port's fetch queue either as an AR or, when its
function is in reset, dropped, and ``fetch_sent`` reports each one in order.
The fetch engine keeps these reports beside its read entries in a queue
with a registered head, because the drop flag at the head decides the read
data ready. For a dropped read it passes on the SQEs with zero data and no
error, without waiting for read data, so the parser drops them and their tag
credits and fetch slot come back as for any other read. Only reads already in the AR
register go out after a reset starts.

The fetch engine keeps no consumed-head RAM. The head sent on
``sq_head`` is computed from the queue position of each SQE as the SQE is
passed on.

Tag pool
~~~~~~~~

Every tag event runs through one read-modify-write pipeline of four stages
after admission, and one event is admitted per cycle.

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      reads the state, info and completion word RAMs, writes the info,
       command context and source of an allocation, computes the transfer
       end and the block alignment of offset and length
2      registers the RAM data, looks up the function reset and compares the
       tag with the three events ahead
3      steps the tag state, with the three last results forwarded into it,
       and writes the completion word RAM
4      registers the results, pushes them into the output queues and writes
       the state and length RAMs from the newest result
=====  ==================================================================

The tag RAMs are 4,096 words deep and span 16 to 128 register-file macros
each. Every RAM takes its address from its own copy of the tag register,
because one register cannot drive the address pins of every macro within
the period. The copies carry the ``keep`` attribute so that synthesis does
not merge them. The state RAM is written one cycle after the step for the
same reason, so the step sees three forwarded results and not two. The
length and direction word read by the ``cmd_ctx`` lookup is cut into four
RAMs of at most 7 bits. Each folds eight tags into a macro row, so a lane
of its write mask drives 28 macro pins.

The pool has three output queues of 8 entries (``xfer``, ``cpl_req`` and
the event queue) and a done queue for each source (``fw_done`` and
``be_done``). An event is admitted only while each queue that it can push
has room for every event in flight, so a queue held by its consumer stops
only the events that can push it.

Each done queue is 256 entries deep (``DONE_DEPTH``, or ``NUM_TAG`` when
that is smaller) and sits behind the RAM wrapper. The pool counts the dones
it owes each source. The count rises when a transfer request of that source
reaches stage 1 and falls when a done leaves the pool. Every transfer
request yields exactly one done, either at once (reject, abort or recorded
error) or at the end of its transfer, and the done goes to the source that
sent the request. A request is admitted only while the count of its source,
with a request of that source still in stage 1 added, is below
``DONE_DEPTH``. The queue therefore always
has room for the done of every request admitted, and a transfer end needs
no done room at all. This matters because the ends of both sources come on
one input from the data mover, in write response order. An end that waited
for a held done queue would stop every end behind it, and with them the
write responses of its direction. A source that holds its done queue holds
back only its own transfer and completion queue. The performance tests
peak at 125 owed dones of the back end, well inside the depth. Skid
buffers in the pool input and in ``ocn_fw_if`` or ``ocn_be_if`` hold up to
four requests of a source, and the interface unit up to two of its dones,
so at the ports a source can have up to six more dones owed than the pool
counts.

Each done queue leaves the pool through a skid buffer. The queue's pop
decides whether a push bypasses its RAM, so a ready taken straight from the
port would reach every write mask pin of the folded register file in the
same cycle.

================================  ==========================================
Event                             Needs room in
================================  ==========================================
allocation with an error status   ``cpl_req``
other allocation                  none
transfer request                  ``xfer`` and the done queue of its source,
                                  by the owed count
completion                        ``cpl_req`` and the event queue
transfer end                      ``cpl_req``
release                           none
SQ create broadcast               none
================================  ==========================================

A completion needs room in the event queue because it raises
``EVT_STRAY_CPL`` when its tag is not dispatched to its source, which is
known only in stage 3.

A waiting SQ create broadcast is admitted ahead of every allocation. It
clears the SQ's count of outstanding tags, and an allocation of the new SQ
admitted ahead of it would be erased by that clear. An allocation that is
still on its way to the count when the clear is written keeps the SQ busy.
A message from the back end or firmware can reach the input while the
parser still holds the allocation of its tag in its output queue, so a
message or transfer end is never admitted while an allocation waits.
Releases and SQ creates take turns with the messages and transfer ends. A
release pushes no output queue, so it is admitted without room and ahead of
a waiting allocation. The completion engine takes a completion only when it
has room for its CQE write, and that room comes back only as releases are
taken, so a release held behind a full ``cpl_req`` queue would deadlock the
two units under a burst of completions. The free tag output and the
allocation ready are low from the edge that samples ``i_rst_n`` low until the
edge that samples it high.

Completion engine
~~~~~~~~~~~~~~~~~

Completions, CQ head doorbells and flush steps run through one pipeline.

=====  ==================================================================
Stage  Work
=====  ==================================================================
0      picks the operation and reads the CQ word and the head
1      registers the RAM data and reads the link and words of a popped tag
2      decides and writes, with the last two writes forwarded into it
3      sends the CQE and writes the link of a parked completion
=====  ==================================================================

The link and words RAMs span 8 and 64 macros and are read in stage 1 from
register copies of the tag, so the chain queue output only feeds the issue
multiplexer. The oldest entry of the chain queue is held in a head register,
loaded straight from stage 2 when the queue is empty, so the pick and the CQ
context lookup index start at flops without slowing a chain. A link is
written one cycle after its decision from the first forwarding register, and
the two forwarded writes still cover every link read. A flush reads the live
flag of its CQ through a copy of the CQ index. A create has its slot decoded
in groups of 32 in stage 1, ahead of the write of the live flag in stage 2.

Parked completions replay through a chain queue of 16 entries, at one
completion every 3 cycles for each CQ. A global count of active chains
stalls head doorbells and flush operations while 16 chains are active.

A head doorbell is checked against the written tail, not the tail that
stage 2 keeps. Every CQE sent from stage 3 enters a queue of 16 entries
(``ocn_cpl_sent``) with its CQ and slot, and leaves it when ``ocn_host_wr``
pulses ``cqe_w_sent`` for its beat on the host W channel. The CQE port and
the W register of the write port hold at most 10 beats, and completions
stall while the queue has no room for the CQEs in flight. In stage 1 the
queue is searched for the oldest entry of the doorbell's CQ, and the CQEs
of the two operations ahead, which the search misses, are compared
separately. Stage 2 takes the slot of the oldest of these as the end of the
range, or the tail when there is none. A beat sent while the doorbell is in
stage 1 or 2 still counts as unsent, which can only refuse a head that the
host rang before it could read the entry.

Data mover
~~~~~~~~~~

``ocn_dma`` has one scheduler (``ocn_dma_sched``) and one pipe per direction.
A scheduler keeps a descriptor (offset, bytes left, buffer address, PI flags)
for every tag in RAM, links the transfers of each function into a list, and
runs the byte DRR over the lists. It pops the head transfer of the function
in turn, cuts one chunk from it, charges the chunk's bytes and gives the
chunk one of its chunk ids. The transfer goes back to the tail of its
list only when the chunk's translation has ended, so a transfer has at most
one chunk in translation and its chunks reach the pipe in order.

A direction owns 16 chunk ids, and uses a number in proportion to the slots
that bound its pipe (``H2B_IDS`` and ``B2H_IDS`` in ``ocn_dma_pkg``): 16 at
the default 64 host write slots (B2H) and 80 data read slots (H2B), and
never fewer than 4. The reduced build therefore uses 4
in each direction. An id is held from the cut until the pipe front has split
the chunk into bursts, so ids beyond what the slots drain only queue chunks
ahead of the front. A chunk that waits for a list read is overtaken there by
later chunks, and with 16 ids in front of 16 write slots the bytes that each
function got at the host over 20,000 cycles were off its weight by two
chunks (one function at half the weight of another got 0.3005 instead of
1/3). With 4 ids the same run gives 0.3276.

Chunks of both directions share one command context lookup. The request
is registered after the pick and leaves the data mover a cycle later,
because its tag addresses every bank of the tag pool's context RAMs, so the
context arrives three cycles after the pick. The PSDT of the
context sends a chunk to the PRP or the SGL queue (4 entries each), and the
PI setup of the chunk is written to a table by chunk id. The block index of
the setup is the chunk offset divided by the host block size. For 520 and
4104 byte blocks the offset is a whole number of blocks, so the divide is a
multiply by the inverse of 65 or 513 modulo 2^16, which is two or one adds.

Segments come back into a queue per engine and direction, of 3 entries for
every chunk id in use for PRP and of 32 entries for SGL. A PRP chunk is
ready for the pipe when its last segment is queued. An SGL chunk is ready
once the scheduler has settled its length, five cycles after its last
segment, because the SGL engine may have ended it at 16 host bursts. The
data mover sums the segment lengths of every SGL chunk. A sum below the
chunk length marks a cut chunk, for which the scheduler reads the chunk as
it was cut and builds, over three stages:

* the transfer's descriptor for the rest of the chunk, with the offset and
  buffer address after the cut and the place of the cut inside its block,
  so that the next pop cuts exactly the rest, and
* the chunk table entry of the cut chunk, with the bytes translated, the
  buffer bytes (with PRACT, 8 more for every block that ends in the chunk)
  and the bytes to refund.

These writes take the descriptor and chunk table write ports ahead of a new
cut or an intake, which wait one cycle.

The pipe front takes one ready chunk at a time, PRP, SGL and terminators in
turn. It reads the chunk table, issues the chunk's buffer job, and splits the
segments into host bursts within 512-byte blocks. When the chunk is done it
charges the function the shortfall of every burst under 256 bytes, less the
refund of a cut chunk, and frees the chunk id. A terminator leaves as a
marker, on the job port for H2B and on the burst port for B2H, and is
neither split nor charged.

==============  ==========================================================
Pipe            Stages after the front
==============  ==========================================================
H2B             host reads, normalize to lane 0, PI unit, align to the
                buffer address, buffer writes
B2H             buffer reads, normalize to lane 0, PI unit, align to the
                host address, host writes
==============  ==========================================================

Each pipe queues the PI setup of every data chunk (32 entries for H2B at the
default sizes, 4 for B2H) as its buffer job is issued, so setups reach the
PI unit in the order of the chunks' beats. A chunk that does not carry PI
gets a pass setup. A PI setup carries the tag and a resume flag, set when
the chunk starts inside a block after a cut, and the PI unit then continues
the block from the state it kept under that tag.

PRP engine
~~~~~~~~~~

A chunk whose pages need list entries takes a cursor slot, and the walker
reads the entries it needs into the slot's window of 16, one read at a time
per slot. A failed list read, or a pointer to the next list page with a page
offset, marks the slot with the index of the first entry it stands for: the
first entry of the read, or the first entry of the page behind the pointer.
A misaligned PRP2 list pointer stands for entry 0. The generator moves the
chunk's pages up to that entry, PRP1's page always among them, and ends the
chunk with an error segment at the first page whose entry is at or past the
index.

The 32 slots keep in flops only the state that is read for several slots in
the same cycle. These are the tag, the chunk id, the window bounds
(``buf_base`` and ``pos_index``), the last entry needed, the MPS and the error
marks, which the tag match, the hit check, the list side and the generator
read independently. The fields that only the walker reads are held in three
RAMs of 32 words. One holds the plan written at intake (entries, MPS, first
entry needed and function), one the list address set by a restart from PRP2
or by a chain pointer, and one the list address left by a walk step. A flag
per slot selects the address RAM that holds the current address. The walker
issues the three reads as it takes the slot from its queue, so the words are
there in its load cycle. An intake write of the same slot's plan in that
cycle is forwarded around the RAM, because the RAM returns the old word. No
address RAM is written for the slot in that cycle, because a restart or a
chain writes a slot as it enters the walk queue and a walk step writes the
slot that the walker holds. An assertion checks this. With OCN_RAM_MACROS
defined, the three RAMs map to register file macros at both sizes.

SGL engine
~~~~~~~~~~

``ocn_sgl`` keeps 32 cursor slots. A chunk takes the slot of its tag when one
is valid and idle, else a free slot, else an idle victim. A chunk that does
not continue where its slot stopped, or that finds no slot, walks again from
SGL1. Each slot holds its cursor (offset, place in the current data block,
current list address and descriptors left), a window of up to 16 descriptors
read ahead, and a ring of 16 segments.

One walker serves the runnable slots in turn. A segment takes it five cycles,
and a descriptor taken from the window three more. When the window is empty
and the list has descriptors left, the walker issues a list read of up to 16
descriptors (split where it crosses 512 bytes, at most 4 reads out per
function) and parks the slot, so a slot waiting on host memory holds back no
other.
Reads return through ``ocn_host_rd`` in issue order for the list client. The
emitter sends the ring of a finished walk as the chunk's segments, back to
back, and an error as one final segment.

The walker counts the host bursts of the chunk as it takes each segment and
ends the chunk as the specification gives it. Every cut falls on an 8-byte
boundary of host data. The count never passes 16, so a chunk never has more
segments than its ring holds. The slot keeps its cursor at the cut, so the
rest of the chunk, which the data mover sends next, resumes there.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

``ocn_pi`` sees beats with the chunk's first byte on lane 0 and works on
qwords, because every block, PI and chunk boundary of a PI transfer falls on
8 bytes. One instance sits in each pipe. Every chunk, with or without PI, is
announced by a setup (``pi_chunk_t``) that names its tag, mode, block size,
PI type, PRCHK, ILBRT, block index, LBAT and LBATM.

=====  ============================================================
Stage  Work
=====  ============================================================
0      qword position in the block, PI or insertion point in the beat, reference tag of the block
1      CRC of each qword alone
2      qwords combined into the part before the cut and the part after it
3      running guard, shifted by the qwords of the beat
4      PI checks, first error of the chunk, repacking for insert and strip
=====  ============================================================

Each of stages 1 to 3 holds one XOR tree and a mux. The trees take at most
64 inputs in stages 1 and 2 and 17 in stage 3. A setup passes a 2-entry
FIFO and is registered before its chunk's first beat enters stage 0, so it
must arrive at least two cycles ahead of that beat to cost no cycle. The
first block's reference tag (ILBRT plus the block index, or ILBRT for type
3) is added as the setup is registered. All stages move together, and a beat
is taken every cycle unless the repacker needs an extra output cycle. The
repacker drops the PI qword for strip and puts the tuple in after the
block's last data qword for insert. An insert beat that overflows by 4
qwords, or a chunk end that leaves qwords over, takes that extra cycle.

A beat carries an error flag that stays set to the chunk's end, and the lane
where an error that begins in that beat begins (``err_lane``), which the
normalizer sets from the byte where the failing read beat or the
untranslated part enters the stream. Stage 4 keeps the read error when it
begins at or before the last byte of the failing PI, and the check error
otherwise. ``ocn_dma_done`` then takes the flag of every write burst, in
order, ahead of that burst's own response, so the first error of a transfer
wins to within the beat that ends each burst.

A chunk may start and end inside a block when the data mover cuts it at 16
host bursts. At every chunk end the unit saves, under the chunk's tag, the
qword position, the reference tag of the open block and the guard carried so
far. Position and reference tag are written at stage 0 and the guard at
stage 3, so they sit in two ``ocn_ram_1r1w`` of 4,096 entries. A chunk with
``resume`` set reads the position and reference tag as its setup is
registered, and the guard as its first beat enters stage 3. The chunk just
before it writes in those same cycles, so when that chunk has the same tag
the unit takes the values from its own registers instead of the RAMs. Any
earlier chunk has written by then. The PI tuple is never split, so no
application tag state is kept. The RAMs are never cleared, and an entry is
read only by a later chunk of the transfer that wrote it.

A chunk's check failures are reported on its last beat. A block split by a
cut is checked in the chunk that holds its PI.

Interrupt unit
~~~~~~~~~~~~~~

``ocn_intr`` passes CQE events, the coalescing sweep, MSI-X table and PBA
accesses, coalescing settings, sends and the interrupt clear walk through
one pipeline, at one operation per cycle. It reads the vector ranges from a
copy of ``func_res`` registered at its input, to keep that port off the
per-function CQE event counts. A range change therefore reaches it one cycle
after the other readers, which is still no later than the cycle the
``CTL_FUNC_RES`` response is first offered. The sweep takes at least every
other issue slot while the owed limit below allows it. The remaining slots
go to BAR accesses, then coalescing settings, then the clear walk, and then
to sends and CQE events.

=====  ============================================================
Stage  Work
=====  ============================================================
0      picks the operation, reads the coalescing RAM, decodes the
       vector into one-hot group and entry selects
1      reads and writes the per-vector flags, decides whether the
       vector fires, and counts the writes it owes
2      reads the table entry and writes it back, queues the MSI-X
       write of a send and registers the read answer
=====  ============================================================

The per-vector flags (mask, PBA, written, coalescing valid and owed) are
flops. Stage 1 selects them with the one-hot selects registered at issue, 16
groups of 64 vectors, so that no select drives more than about a hundred
gates.

The coalescing RAM holds the settings and the state of a vector in one 66-bit
word, which the RAM wrapper does not fold, so its writes need no lane mask. A
word of a vector whose valid flag is clear reads as the default settings and
an idle state. Every write carries the whole word and reaches the RAM one
cycle after stage 1, so stage 1 forwards the last two writes. A coalescing
setting from firmware is written by its own operation, and its response is
registered as that operation issues.

The MSI-X table is one RAM of 94-bit entries. A table write is merged in
stage 2 with the entry read in stage 1 and written back whole, and the entry
written in the cycle before is forwarded. An entry that was never written
reads as zero, and so does any part of it not yet written.

A firing of an unmasked vector, or its pending bit found with the vector
unmasked, does not queue a write. It adds one to the count of writes the
vector owes, kept in its coalescing word, and sets its owed flag. A vector
that is masked when a CQE event, the sweep, a table write or a send meets
it with writes owed clears the count and sets its PBA bit instead. CQE
events therefore never wait for the host port, and each owed write stands
for exactly one firing or one pending bit. The owed total over all vectors
is kept from the registered coalescing write. CQE events, the sweep and
table writes are not issued while that total, plus one for the write in
flight and one for an operation in stage 1 that may owe a write, is 255 or
more, which keeps every count within its 8-bit field.

A rise of a function's mask level (``i_func_mask`` high or ``i_msix_en``
low) withdraws every write the function owes, but the unit meets each vector
only at its next operation, when the level may have fallen again. Each
function therefore keeps a 14-bit epoch, which steps at a rise of its level
if any of its vectors has been written since the last step. Every CQE event,
sweep, table write or send that meets a vector with writes owed writes its
coalescing word back with the epoch of the vector's function, counting a
step in the same cycle. One that finds an older epoch there clears the count
and sets the PBA bit, as a mask does. If the vector is unmasked by then, the
bit turns at once into one owed write, which a send sends straight away.
While a withdrawn write of the vector still waits in ``ocn_intr_send``, the
bit is left for a later sweep instead, because the withdrawal will set it
again and the two must give one write. The sweep likewise leaves a pending
bit alone while a withdrawn write of its vector is queued. The one exception
is the unmask by a table write below.

A table write of the mask dword that leaves the entry unmasked does not
wait. It takes the PBA bit, the stale owed writes and the withdrawn writes of
the vector still in the queue together as one owed write and clears the PBA
bit. Writes owed from the current epoch keep their count. In the same cycle
``ocn_intr_send`` marks each withdrawn write of the vector as dropped, so it
sets no PBA bit when it reaches the head. The writes of the vector that are
not withdrawn stay queued. Should a withdrawn write of the vector leave the
head in that cycle, the clear of the PBA bit wins over its set. The mark
costs one vector compare per slot. It looks up the function levels by the
function of the table write rather than the one in the coalescing word, to
keep the RAM read out of its path.

An epoch steps at most once per coalescing write of its function. An owing
vector is written by the sweep at least once per 1,024 sweeps, and between
two sweeps there is at most one other operation while the owed limit allows
the sweep, and a few sends when it does not. A few thousand steps at most
therefore separate two writes of an owing vector, well inside the 16,384
that the epoch tells apart, so a wrapped epoch is never taken for the current
one. A vector that owes nothing keeps whatever epoch it last had, which is
harmless because there is nothing to withdraw.

A send operation takes one owed write of a vector. The owed flags are
searched in turn from the vector sent last, a group of 64 first and the
vector within it in the next cycle, so a function's backlog delays another
function's write by at most one send per owed vector ahead of it in the
turn. Sends and CQE events alternate when both wait. Stage 2 reads the
entry for a send and queues the write in ``ocn_intr_send``, which holds up
to 4 writes. A queued write is withdrawn, and sets the PBA bit of its
vector, when a table write masks the vector or when ``i_func_mask`` or
``i_msix_en`` of its function masks it. The marks are taken in every cycle,
but a marked write leaves only from the head of the queue, so its PBA bit
is set once the writes ahead of it have gone. An FLR clear of the vector,
or a table write that unmasks it as above, drops it without a PBA bit.

``ocn_host_wr`` takes an MSI-X request only as it enters its AW register,
so a withdrawn write never reaches the host. The request valid from
``ocn_intr_send`` can therefore fall without a handshake. The ready is a
flop. When a request waits and the next cycle is sure to have a write slot,
W order room and AW room, that cycle is reserved for MSI-X and the ready is
raised in it. A request that is withdrawn by then leaves the cycle to the
other clients. A turn is not reserved in the cycle after a handshake, so
MSI-X takes at most every other AW cycle, and a request waits at least one
cycle for its ready. The W beat of each write waits behind its AW in a
queue of 15 ahead of an output register in ``ocn_intr_send``, 16 beats in
all, and is offered from the cycle after the AW handshake. The next AW does
not wait for it. Up to 16 issued writes await their responses, shared by
all vectors.

Each CQE write response with IEN set queues an event for ``ocn_intr`` and
is reported on ``intr_push``. ``ocn_intr`` counts these events per function
until it picks or drops them, and its clear step for a function in reset
ends only when that count is zero. Otherwise an event of a CQE posted before
the reset, still queued when the reset ends, would fire its vector or set its
pending bit after the end. The clear step also waits until no vector of the
function owes a write. A controller reset keeps the owed counts, whose
writes are sent before the clear step ends, and an FLR clears them.

Host and buffer ports
~~~~~~~~~~~~~~~~~~~~~

The reorder RAM of ``ocn_host_rd`` is split into three banks by client. Data
reads use IDs 0 to 79, list reads 80 to 95 and SQE fetch reads 96 to 127. A
burst is delivered to its client only once all of its beats have arrived.

A read whose function is in reset when it reaches the head of its client
queue is dropped there. Only the 2 reads in the AR register can therefore
go out after a reset starts. A dropped fetch read is reported on
``fetch_sent``. A dropped list or data read takes its slot and reorder entry
as if issued, but goes to no AR. Its slot is marked done and failed at once,
and the client receives its beats in their place in the client order, with
zero data and the error flag set. The pick gives such a drop priority over
any AR issue and does not need AR room, so a host that holds ARREADY low
does not hold the drain.

``ocn_host_wr`` shares its write slots among its clients. Data may hold
seven eighths of them, CQEs 24 and MSI-X writes 16, or every slot when there
are fewer, which is 56, 24 and 16 of the 64 slots of the default build and
14, 16 and 16 of the 16 of the reduced build. A CQE cap scaled down with
the slots (6 of 16) held CQE writes back so long that their tags were
missing for whole Arbitration Bursts (small/top_arb_burst). At least 8
slots are required. CQE and MSI-X bursts are served first, but at most 4
of them go ahead of a data AW that is waiting. No MSI-X turn is reserved
over a data AW whose turn has come. The W order keeps 16 entries, 15 in a
queue and the head in flops, so that each client's W ready comes from
registers. Each CQE beat taken on the W channel is reported to the
completion engine on ``cqe_w_sent``.

A data or CQE write whose function is in reset when it reaches the head of
its client queue is dropped there, as reads are in ``ocn_host_rd``, so only
the 2 writes in the AW register can go out after a reset starts. A drop
takes a slot and its place in the W order and the client's B order, but
goes to no AW and needs no AW room. The beats of a dropped data burst are
taken from the client and discarded. A dropped CQE beat passes through the
W register without W valid, so ``cqe_w_sent`` still reports CQE beats in
order. The slot of a drop is answered OKAY once its last beat is taken. The
transfer it belongs to ends with ``XD_ABORT`` like every transfer of the
function, and the completion engine discards the CQE. MSI-X writes are
never dropped.

``ocn_buf_axi`` issues bursts of at most 16 beats that end on 512-byte
boundaries, and holds read data in a 64-beat ring.

Queue depths of the data path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each depth below covers one loop, given in cycles at the host latency L of
up to 667 cycles (533 plus 25%) and the buffer model's latency of up to 12
cycles. A chunk is at most 4 KB of host data and a burst at most 16 beats.
The last column says whether the depth follows the slot counts of the
build. The figures come from reading the RTL and from the runs named in
the text, not from a search over depths.

.. list-table::
   :header-rows: 1
   :widths: 20 16 8 44 12

   * - Unit
     - Queue
     - Depth
     - Loop it covers
     - Follows slots
   * - ``ocn_dma_sched``
     - chunk ids in use
     - 16
     - cut to the pipe front, which is a list read (L plus about 40 cycles,
       so 710) when the chunk misses the cursor cache. At 32 bytes per
       cycle the front needs 5.5 more chunks meanwhile, plus the chunk it
       splits and the one being cut, so 8 ids cover one miss and 16 cover
       two at once.
     - yes, 4 in the reduced build
   * - ``ocn_dma_sched``, ``ocn_dma``
     - chunk table, cut snapshots, PI table, append queues, SGL lengths
     - 16
     - one entry per chunk id in use
     - yes, 4 in the reduced build
   * - ``ocn_dma``
     - PRP and SGL chunk queues
     - 4
     - context lookup of 3 cycles plus the entry taken, so a lookup can
       issue every cycle. The two schedulers cut at most 2 chunks in 6
       cycles.
     - not slot bound
   * - ``ocn_dma``
     - PRP segment queues, per direction
     - 48
     - segments of translated chunks waiting for the front, at most 3 per
       PRP chunk at 4 KB pages for each chunk id in use
     - yes, 12 in the reduced build
   * - ``ocn_dma``
     - SGL segment queues, per direction
     - 32
     - two chunks of 16 segments, so that the next chunk is queued while
       the front splits one. A chunk goes to the front only whole, so one
       chunk is the least that cannot lock up.
     - not slot bound
   * - ``ocn_dma_b2h``
     - buffer jobs and PI setups
     - 4
     - a chunk from its job to its first beat at the PI stage: buffer read
       issue, up to 12 cycles of buffer latency, repacking and 2 setup
       stages, about 20 cycles, against 128 cycles for a 4 KB chunk
     - not slot bound
   * - ``ocn_dma_b2h``
     - buffer read info
     - 16
     - buffer read bursts issued and waiting for data, at most the 64 beats
       of the buffer port's ring, or 16 bursts of one beat
     - not slot bound
   * - ``ocn_dma_b2h``
     - host write descriptors, write addresses
     - 16, 8
     - a burst from the front to its beats at the aligner, about 25 cycles
       through the buffer read, repacking and the PI unit, so 2 full
       bursts or up to 25 short ones, and the write port's AW acceptance
     - not slot bound
   * - ``ocn_dma_b2h``
     - write tracking
     - 64
     - host write bursts waiting for their B response, at most the data
       client's write slots (56 at 64 slots, 14 in the reduced build),
       plus 8 chunk ends and discards without one
     - yes, 24 in the reduced build
   * - ``ocn_dma_h2b``
     - host read info
     - 64
     - host data reads from the front to their data at the pack stage, at
       most the data read slots and 24 KB (48 full bursts) in flight, plus
       9 queued in the read queue, the client queue, the AR register and
       the stream. The slots plus 9 are kept, up to 64.
     - yes, 25 in the reduced build
   * - ``ocn_dma_h2b``
     - buffer jobs and PI setups
     - 32
     - chunks whose host reads are in flight, over L: 6 chunks of 4 KB at
       24 KB, and short chunks of one read each up to the data read slots,
       at most 32 and at least 4
     - yes, 16 in the reduced build
   * - ``ocn_dma_h2b``
     - buffer write descriptors, write addresses
     - 16, 8
     - a burst from the split to its beats at the aligner, and the buffer
       port's AW acceptance
     - not slot bound
   * - ``ocn_dma_h2b``
     - write tracking
     - 16
     - buffer write requests from their last beat at the aligner to their
       response from the buffer port, 12 cycles of buffer latency and 3 of
       the port, so 16 requests of one beat
     - not slot bound
   * - ``ocn_dma_done``
     - transfer ends
     - 4
     - one registered stage ahead of the queue, so a track entry is taken
       every cycle
     - not slot bound
   * - ``ocn_host_rd``
     - client queues, AR register
     - 2 each
     - registered ready, one beat per cycle
     - not slot bound
   * - ``ocn_host_rd``
     - reorder RAM banks, list order queues
     - 16 beats per slot, list slots
     - one entry per read slot
     - yes
   * - ``ocn_host_rd_stream``
     - output queue
     - 3
     - RAM read of 1 cycle and a queue of 2, one beat per cycle without
       looking at the client's ready
     - not slot bound
   * - ``ocn_host_wr``
     - data and CQE request queues, AW and W registers
     - 2 each
     - registered ready, one request or beat per cycle. MSI-X requests have
       no queue, and their ready is a turn at the AW pick reserved a cycle
       ahead.
     - not slot bound
   * - ``ocn_host_wr``
     - data cap and B order queue
     - 56
     - data bursts over the write response loop of L cycles. At one beat
       per cycle, 667 cycles hold 42 bursts of 16 beats, and the rest covers
       the shorter bursts at the ends of a chunk. The 8 slots left over are
       always open to CQEs and MSI-X writes.
     - yes, 14 in the reduced build
   * - ``ocn_host_wr``
     - CQE cap and B order queue
     - 24
     - CQE writes over L, one every 28 cycles at 667 cycles, against one
       CQE per 130 cycles for 4 KB commands at the throughput target
     - cut to the slot count, 16 in the reduced build
   * - ``ocn_host_wr``
     - MSI-X cap and B order queue
     - 16
     - MSI-X writes over L, one every 42 cycles at 667 cycles, and at most
       one per CQE before coalescing
     - cut to the slot count, 16 in the reduced build
   * - ``ocn_host_wr``
     - W order queue
     - 16
     - AWs granted ahead of their beats. A 16-beat burst streams for 16
       cycles, and one AW can be granted in each of them.
     - not slot bound
   * - ``ocn_buf_axi``
     - read ring, write IDs
     - 64 beats, 64
     - buffer reads and writes in flight at one beat per cycle. The port's
       unit test asks for that rate behind a buffer of 20 cycles, and a read
       reserves its burst of up to 16 beats at issue, so the ring holds 20
       beats in flight, the burst being returned and the next one. At 32
       beats the test read 3,448 beats in 4,318 cycles.
     - not slot bound
   * - ``ocn_buf_axi``
     - output queue, W order queue
     - 3, 8
     - as for the host read stream, and AWs ahead of their beats
     - not slot bound

Each depth that follows the slot counts is derived in ``ocn_dma_pkg`` from
``DATA_RD_SLOTS`` and ``HOST_WR_SLOTS``, so the reduced build shrinks with
them. The SGL segment queues, the H2B write tracking and the PRP segment
queues at the default sizes were cut to their loops. The buffer port's ring
and write IDs stay at 64. The host write port's client caps follow its
slot count, as its rows give.

At the reduced sizes arrays of up to 4,096 bits stay in flops. The segment
queues are small enough to stay in flops there, each SGL queue (32 entries)
taking about 19,000 cells and each PRP queue (12 entries) about 8,700.

Timing of the data path units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The data mover, the host ports and the buffer port meet 533 MHz at the slow
corner in ``make synth TOP=<module>`` under the port budgets of the SDC
(README, Synthesis). The flow does not buffer a net that drives macro pins
before placement, and the tag-indexed RAMs of 4,096 entries are built from
up to 64 register-file macros. The RAM wrappers therefore give every bank
its own row addresses and write mask, gated by its select, and every group
of 8 banks its own write data. The context lookup of ``ocn_dma`` leaves
from a register, because decided by the pick and the queue room check it
would fan out into every context RAM bank of the tag pool in the same
cycle.
