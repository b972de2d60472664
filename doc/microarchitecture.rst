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

The SGL engine and the PI unit are built and have unit tests, but they are
not yet instantiated in ``ocn_top``. Until they are, the top level builds the
parser and the data mover with SGL and PI support off, whatever ``SGL_EN`` and
``PI_EN`` are set to. A command with PSDT 01b therefore completes with Invalid
Field in Command, and a namespace format with PI is refused.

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

==========================  ========  ========================  =============================================
Export                      Owner     Readers                   Meaning
==========================  ========  ========================  =============================================
``func_cfg[FUNCS]``         regs      fetch_arb, cmd_parse      ``func_cfg_t``: enabled, CC.MPS, CC.AMS
``func_res[FUNCS]``         qctx      regs, sqe_fetch, cpl,     ``func_res_t``: queue and vector ranges
                                      intr
``sq_deleting[NUM_QSLOT]``  qctx      cmd_parse                 SQ delete in progress
``func_rst[FUNCS]``         rst_err   regs, qctx, fetch_arb,    function in controller reset or FLR
                                      sqe_fetch, cmd_parse,
                                      tag_pool, dma, prp, cpl
``func_flr[FUNCS]``         rst_err   regs                      FLR in progress (BAR reads of the function
                                                                return zero and writes are dropped)
``func_cfs[FUNCS]``         rst_err   regs                      CSTS.CFS
``tags_zero[FUNCS]``        tag_pool  rst_err                   function holds no tag
``rd_idle[FUNCS]``          host_rd   rst_err                   no host read outstanding for the function
``wr_idle[FUNCS]``          host_wr   rst_err                   no host write outstanding for the function
``dma_idle[FUNCS]``         dma       rst_err                   no transfer queued or active for the function
==========================  ========  ========================  =============================================

The completion engine reads the function ranges for the flush walk of a
function in reset. The tag pool answers a transfer request of a function in
reset with ``XD_ABORT``.

Unit details
------------

Fetch arbiter and SQE fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An admin grant always takes its tag from the admin-only pool of 6 per
function. An I/O grant is sized to the credits available. The arbiter picks
at most every other cycle, and one function at most once every 4 cycles. For
DRR a function with fetch reads outstanding counts as backlogged.

Under weighted round robin each class of a function keeps a signed credit in
SQEs. A grant is charged its full count at the pick, and the SQEs it did not
fetch are refunded when its grant done returns. Classes with an SQ queued and
credit left are served high first. When no queued class has credit left,
every class gets its weight (HPW + 1, MPW + 1 or LPW + 1) added in one step,
and a class with no SQ queued is capped at twice its weight. A class that
overdraws by part of a burst sits out refills until the debt is paid, so the
class shares hold in SQEs fetched whatever the burst and however short the
SQs run.

The SQE fetch engine keeps no consumed-head RAM. The head sent on
``sq_head`` is computed from the queue position of each SQE as the SQE is
passed on.

Completion engine
~~~~~~~~~~~~~~~~~

Completions, CQ head doorbells and flush steps run through one pipeline.

=====  ============================================================
Stage  Work
=====  ============================================================
0      issues the RAM reads
1      registers the RAM data
2      decides and writes, with the last two writes forwarded into it
3      sends the CQE
=====  ============================================================

Parked completions replay through a chain queue of 16 entries, at one
completion every 3 cycles for each CQ. A global count of active chains
stalls head doorbells and flush operations while 16 chains are active.

Host and buffer ports
~~~~~~~~~~~~~~~~~~~~~

The reorder RAM of ``ocn_host_rd`` is split into three banks by client. Data
reads use IDs 0 to 79, list reads 80 to 95 and SQE fetch reads 96 to 127. A
burst is delivered to its client only once all of its beats have arrived.

``ocn_host_wr`` shares its 64 write slots among its clients, with at most 56
held by data, 24 by CQEs and 16 by MSI-X writes. CQE and MSI-X bursts are
served first, but at most 4 of them go ahead of a data AW that is waiting.

``ocn_buf_axi`` issues bursts of at most 16 beats that end on 512-byte
boundaries, and holds read data in a 64-beat ring.
