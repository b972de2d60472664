Test plan
=========

The block is verified by unit testbenches in ``dv/unit`` and by the
top-level testbench ``tb_ocn`` in ``dv/tb``, whose tests are listed in
``dv/tb/tests.list``. Every top-level test compares each CQE, every byte
placed in host memory and in the buffer, and the interrupt counts with the
C reference model. What each test does is described in ``dv/tb/README.rst``.
This plan lists the cases that the suite must reach, each as a named cover
point.

Cover points
------------

Each cover point is an SVA ``cover property`` whose label is the name given
below. Points seen at the ports are in ``tb_ocn_cover``
(``dv/tb/tb_ocn_cover.sv``), which is bound to ``ocn_top``. Points that need
state inside a unit are in ``dv/tb/tb_ocn_cover_units.sv``, bound by module
name, so they are sampled both in the top-level build and in the unit
testbenches whose file list reads that file (cpl, cmd_parse, sqe_fetch,
fetch_arb, tag_pool, host_rd, intr, prp, sgl and dma).

Every build of make test counts Verilator line, branch and user coverage,
and each test leaves its own coverage data file. make coverage merges the
files of every unit and top-level test, takes the names of the form
``cov_<name>`` from this document, and fails when one of them is missing
from the merged data or has a count of zero, unless
``dv/coverage_misses.txt`` lists it with its reason. A listed point that is
hit is reported, so the list can be cut. It also fails when line or
branch coverage of ``rtl/`` falls below 90% (see the README). A point
counts in every build that samples it, so the counts of the default, lean
and unit builds add up.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Cover point
     - Tests
   * - A PRP list whose last entry chains to another list page, with a
       nonzero PRP1 offset and a transfer ending mid-page
     - ``cov_prp_chain`` (the PRP walk follows a chain entry)
     - top_prp_chain, top_random_N, prp
   * - A CQ shared by several SQs filling while the host lags one slot
     - ``cov_cq_shared_full`` (a completion parks on a full CQ whose
       previous CQE came from another SQ)
     - top_cq_shared
   * - FLR of one VF while its commands sit at the back end and its DMA is
       in flight, with the other functions running
     - ``cov_corner_flr_busy_vf`` (``CTL_FLR`` accepted for a VF holding
       back-end commands and host bursts while another function is busy)
     - top_flr
   * - A host read error in mid-transfer
     - ``cov_corner_host_read_error`` (an H2B transfer ends with
       ``XD_ERROR`` and Data Transfer Error)
     - top_host_error, top_xfer_errors
   * - A doorbell value beyond the queue size
     - ``cov_db_sq_beyond_size``, ``cov_db_cq_beyond_size``
     - top_db_range, top_db_events

Design review
-------------

Each row of the design review is tied to the points that show its case
happening. Rows 3, 6, 9, 13 and 16 are reached by their unit tests and may
also be reached at the top level.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Cover point
     - Tests
   * - 1
     - ``cov_cq_reset_parked_release`` (a parked completion released
       without a CQE by its function's reset)
     - top_reset_parked, cpl
   * - 2
     - ``cov_pi_4k_h2b``, ``cov_pi_4k_b2h``, ``cov_pi_512_h2b``,
       ``cov_pi_512_b2h`` (PI chunks of 4096 + 8 and 512 + 8 byte blocks)
     - top_pi_formats
   * - 3
     - ``cov_list_unlink_head``, ``cov_list_unlink_middle``,
       ``cov_list_unlink_tail``, ``cov_list_delete_in_service``
     - fetch_arb, top_sq_delete
   * - 4
     - ``cov_status_sq_deletion``
     - top_sq_delete, cmd_parse
   * - 5
     - ``cov_cpl_behind_xfer`` (a back-end completion taken while its
       tag's transfer is still active)
     - top_cpl_behind_xfer
   * - 6
     - ``cov_fetch_cut_at_boundary`` (a read cut at the next 8-entry
       boundary with more entries posted)
     - sqe_fetch, top_random_N
   * - 7
     - ``cov_fetch_slots_full`` (an SQE fetch read waits for one of the 32
       fetch slots)
     - top_fetch_drr
   * - 8
     - ``cov_data_read_byte_cap``, ``cov_data_read_slot_cap``
     - host_rd, top_light_latency_writes
   * - 9
     - ``cov_fetch_db_grant_data`` (doorbell, grant and SQE data in one
       cycle), ``cov_cq_db_meets_cpl`` (a head doorbell and a completion of
       one CQ in adjacent stages)
     - sqe_fetch, cpl
   * - 10
     - ``cov_cq_parked_replay``, ``cov_cpl_behind_xfer``
     - top_cq_shared, top_cpl_behind_xfer
   * - 11
     - ``cov_abort_aborted``, ``cov_abort_not_found``,
       ``cov_status_abort_requested``
     - top_abort, cmd_parse
   * - 12
     - ``cov_tags_admin_grant_io_exhausted`` (an admin grant while the
       function holds all its I/O tags)
     - top_abort_tags_exhausted, fetch_arb
   * - 13
     - ``cov_coalesce_sweep_starved`` (the sweep takes its reserved slot
       after yielding to CQE events)
     - intr, top_coalescing_sweep
   * - 14
     - ``cov_coalesce_flr_clear`` (an FLR clears a vector with CQEs
       counted)
     - top_flr_coalescing, intr
   * - 15
     - ``cov_aqa_kept_after_reset`` (AQA reads nonzero after a controller
       reset, with no AQA write to the function since the reset began)
     - top_reset_parked
   * - 16
     - ``cov_fetch_delete_behind_read`` (a delete marker taken while a
       fetch read is in flight)
     - sqe_fetch, top_sq_delete
   * - 17
     - ``cov_admin_flush_with_held`` (the admin flush marker sent while
       firmware holds admin commands of the function)
     - top_reset_admin_held
   * - 18
     - ``cov_admin_xfer_12k`` (the third 4 KB transfer of a 12 KB admin
       command)
     - top_admin_xfer_len
   * - 19
     - ``cov_sgl_segment_loop_limit`` (the 16th segment descriptor in a
       row without data)
     - top_sgl, top_sgl_loop, sgl
   * - 20
     - ``cov_sgl_burst_cut`` (an SGL chunk cut at its burst limit)
     - top_sgl_fairness, sgl
   * - 21
     - ``cov_tags_admin_all_held`` (a function holds all 6 admin tags)
     - top_tag_partition, fetch_arb

Bounds checked by tests
-----------------------

The bounds below are checked by the tests that reach them rather than by a
cover point. The model takes the start of a controller reset or FLR as 8
cycles after its handshake (the CC write, or the ``CTL_FLR`` request), the
latest start the interface specification allows, so only AR and AW
handshakes after that cycle count against the limits. A command of the
function may still leave ahead of its flush marker after that cycle when the
last R beat of its SQE read came by it.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Bound
     - Tests
   * - While a function waits with SQEs rung and holds credits, the other
       functions together get at most the sum over them of fetch weight + 7
       SQEs before its next grant, with functions going idle and coming back
       and tails rung that add no entry
     - top_fetch_service, top_fetch_refill, small/top_fetch_refill
   * - At most 2 host reads of a function have their AR handshake after
       its controller reset or FLR starts, with SQE fetch reads, PRP list
       reads or SGL segment reads queued at the host port
     - top_reset_fetch_hold, top_reset_list_hold, and the model in every
       test
   * - After an FLR starts at most 2 data or CQE writes of the function have
       their AW handshake, its MSI-X
       writes follow only CQE writes issued before the start, every host
       write of the function has its B response before the FLR response,
       and its transfers end with ``XD_ABORT``, with data, CQE and MSI-X
       writes held behind AWREADY, or with B responses held, at the start
     - top_flr_aw_hold, top_flr_b_hold
   * - A coalescing timer runs out between (time - 1) ticks and time ticks
       plus 2,048 cycles after the B response of the first CQE counted, and
       the threshold fires only after the B response of its last CQE, with
       the B responses held and with AWREADY held low over the window
     - top_coalescing_b_hold, top_coalescing_aw_hold
   * - A ``CTL_VEC_COAL`` change applies to a running timer, which runs out
       on the new time from its first CQE, or within 2,048 cycles of the
       response once that time has passed or the vector fires at once. A
       CQE that fires at once clears the count and timer
     - top_coalescing_change
   * - At most 2 data or CQE writes of a function have their AW handshake
       after its controller reset or FLR starts. MSI-X writes of the
       function are not counted. Data of the function that is never
       written, and host memory written by the 2 allowed writes, are
       accepted.
     - top_reset_*, top_flr*, top_random_full_N, and the model in every
       test
   * - The MSI-X write of a timer firing has its AW handshake at most 64
       cycles after the latest expiry (the aggregation time plus 2,048
       cycles after the first CQE counted), and that of an unmask by the
       configuration levels at most 2,048 plus 64 cycles after the level
       change. Other firings have no cycle bound. The bound is not applied when a cycle from the CQE or unmask
       up to the cycle before the AW handshake held writes off, and a timer
       whose interval held writes off may still be running after its latest
       expiry.
     - top_msix*, top_coalescing*, top_flr_coalescing, and the model in
       every test

A cycle holds writes off when, after its handshakes, 60 or more host
writes are outstanding or 10 or more MSI-X writes, or a host write with
its AW handshake done still has W beats to send, or when
``o_host_awvalid`` is high and ``i_host_awready`` low in it. A write is
outstanding from its AW handshake until it and every earlier write of its
kind have had their B handshake. The kind (data, CQE or MSI-X) is taken
from the first W beat, and a write still without W beats already holds
writes off. The host memory model reports these handshakes to the model in
every cycle.

Queue pressure
--------------

The admin queue to firmware and the PRP walk keep state for many commands
at once. The tests below hold each of them full for long stretches, with the
checks of the model and those named in the table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Cover point
     - Tests
   * - Admin commands of many functions fill the queue to firmware while
       ``i_fw_adm_ready`` is held low, so the admin fetch stalls, then drain
       in bursts and single cycles. Each command reaches firmware once, in
       queue order and as fetched, no function has more than 6 admin SQEs
       fetched, and I/O of a function without admin commands goes on. A
       controller reset with the queue full gives one flush marker, with
       only commands queued at the reset ahead of it, and the function
       works again after its next enable.
     - ``cov_admin_ready_held_long`` (an admin command offered for 1,000
       cycles with the ready low)
     - top_admin_backpressure, small/ and lean/ forms
   * - PRP list commands of several functions and queues, with lists that
       chain, nonzero PRP1 offsets and transfers ending mid-page, each
       moved in up to six transfers in random order, the back end
       completing out of order and the host latency changed over the run
     - ``cov_be_xfers_active_32`` (32 back-end transfers admitted and not
       yet done)
     - top_prp_slots, small/ and lean/ forms

Back-pressure
-------------

A point is hit when a channel's valid is high and its ready low outside
reset, whichever side holds the ready. The R and B channels of the host and
buffer ports have no point, because the block holds their readies high
outside reset (Host and buffer AXI rules in the interface specification).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Cover points
   * - BAR0
     - ``cov_bp_bar_aw``, ``cov_bp_bar_w``, ``cov_bp_bar_b``,
       ``cov_bp_bar_ar``, ``cov_bp_bar_r``
   * - Host
     - ``cov_bp_host_aw``, ``cov_bp_host_w``, ``cov_bp_host_ar``
   * - Buffer
     - ``cov_bp_buf_aw``, ``cov_bp_buf_w``, ``cov_bp_buf_ar``
   * - Firmware
     - ``cov_bp_fw_adm``, ``cov_bp_fw_ctl``, ``cov_bp_fw_ctl_rsp``,
       ``cov_bp_fw_xfer``, ``cov_bp_fw_done``, ``cov_bp_fw_evt``
   * - Back end
     - ``cov_bp_be_cmd``, ``cov_bp_be_xfer``, ``cov_bp_be_done``

Statuses, doorbell errors and events
------------------------------------

The statuses of the command checks are sampled where the parser completes a
command internally, and those found during a transfer on the transfer done
ports. Statuses that the back end or firmware send are not counted.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Status or event
     - Cover point
   * - Command Aborted due to SQ Deletion (0/08h)
     - ``cov_status_sq_deletion``
   * - Command Abort Requested (0/07h)
     - ``cov_status_abort_requested``
   * - Invalid Field in Command (0/02h)
     - ``cov_status_invalid_field``
   * - Invalid Namespace or Format (0/0Bh)
     - ``cov_status_invalid_namespace``
   * - LBA Out of Range (0/80h)
     - ``cov_status_lba_out_of_range``
   * - PRP Offset Invalid (0/13h), at parse and during the walk
     - ``cov_status_prp_offset_parse``, ``cov_status_prp_offset_walk``
   * - Data Transfer Error (0/04h)
     - ``cov_status_data_xfer_error``
   * - Internal Error (0/06h)
     - ``cov_status_internal_error``
   * - SGL Descriptor Type Invalid (0/11h)
     - ``cov_status_sgl_type_invalid``
   * - Invalid SGL Segment Descriptor (0/0Dh)
     - ``cov_status_sgl_segment_invalid``
   * - Data SGL Length Invalid (0/0Fh)
     - ``cov_status_sgl_length_invalid``
   * - End-to-end Guard, Application Tag and Reference Tag Check Errors
       (2/82h to 2/84h)
     - ``cov_status_guard_check``, ``cov_status_apptag_check``,
       ``cov_status_reftag_check``
   * - SQ tail doorbell to a missing queue, and beyond the queue size
     - ``cov_db_sq_no_queue``, ``cov_db_sq_beyond_size``
   * - CQ head doorbell to a missing queue, beyond the queue size, and
       outside the range from head to tail
     - ``cov_db_cq_no_queue``, ``cov_db_cq_beyond_size``,
       ``cov_db_cq_head_range``
   * - Every event type
     - ``cov_evt_sq_db_invalid``, ``cov_evt_cq_db_invalid``,
       ``cov_evt_cc_change``, ``cov_evt_stray_cpl``,
       ``cov_evt_msix_error``, ``cov_evt_fatal``, ``cov_evt_reset_done``

Resets
------

A reset is at idle when its function, or for a hardware reset the whole
block, holds no host burst and no command at firmware or the back end when
it starts, and in mid-traffic otherwise. A hardware reset counts only after
the block has been out of reset once. The access after the end is an AW or
AR handshake on BAR0 (for a hardware reset, also a control request or a
transfer message) in the first cycle after the end. The end of a controller
reset is taken as the first cycle in which its ``EVT_RESET_DONE`` is valid,
and the end of an FLR as the handshake of its ``CR_OK`` response.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Reset
     - At idle
     - In mid-traffic
     - Access right after the end
   * - Hardware
     - ``cov_reset_hw_idle``
     - ``cov_reset_hw_traffic``
     - ``cov_reset_hw_access``
   * - Controller (CC.EN)
     - ``cov_reset_ctrl_idle``
     - ``cov_reset_ctrl_traffic``
     - ``cov_reset_ctrl_access``
   * - FLR
     - ``cov_reset_flr_idle``
     - ``cov_reset_flr_traffic``
     - ``cov_reset_flr_access``

Queues, tags and data formats
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Cover point
   * - Completion parked on a full CQ
     - ``cov_cq_full``
   * - Shared CQ filling
     - ``cov_cq_shared_full``
   * - CQ wrap at 2 and at 4,096 entries
     - ``cov_cq_wrap_min``, ``cov_cq_wrap_max``
   * - SQ fetch wrap at 2 and at 4,096 entries
     - ``cov_sq_wrap_min``, ``cov_sq_wrap_max``
   * - I/O tags of one function exhausted, and the shared overflow
       exhausted
     - ``cov_tags_func_exhausted``, ``cov_tags_overflow_exhausted``
   * - All 4,096 tags in flight (no free tag left)
     - ``cov_tags_all_in_flight``
   * - SGL data block, bit bucket, segment and last segment descriptors,
       host to buffer and buffer to host, and an invalid type
     - ``cov_sgl_data_h2b``, ``cov_sgl_data_b2h``,
       ``cov_sgl_bucket_h2b``, ``cov_sgl_bucket_b2h``,
       ``cov_sgl_segment_h2b``, ``cov_sgl_segment_b2h``,
       ``cov_sgl_last_h2b``, ``cov_sgl_last_b2h``,
       ``cov_sgl_type_invalid``
   * - PI types 1 to 3, host to buffer and buffer to host
     - ``cov_pi_type1_h2b``, ``cov_pi_type2_h2b``, ``cov_pi_type3_h2b``,
       ``cov_pi_type1_b2h``, ``cov_pi_type2_b2h``, ``cov_pi_type3_b2h``
   * - Coalesced interrupt by threshold and by timer
     - ``cov_coalesce_threshold``, ``cov_coalesce_timer``

A bit bucket in a host-to-buffer transfer is decoded and then refused with
SGL Descriptor Type Invalid, which is the case ``cov_sgl_bucket_h2b``
records.
