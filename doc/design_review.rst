Design review
=============

The architecture plan was reviewed before any RTL was written by working
concrete cases through it, and was reviewed again after changes to the
firmware interface, the data length of admin commands and the SGL engine.
Every fault shown is listed below with its fix. Rows 1 to 16 come from the
first review and rows 17 to 21 from the second. Rows from 22 on are faults
that tests and reading of the integrated RTL found later, each worked to a
failing case in the same way. Unit tests are named by their
folder with the case in parentheses, and a test marked "planned" does not
exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Twenty completions park on a CQ that a VF has stopped draining, and
       the VF is then reset by CC.EN or FLR. Park lists replay only on a
       head doorbell, which a function in reset ignores, so the tags are
       never freed and the drain never ends.
     - critical
     - At reset start the completion engine walks every park list of the
       function, releases each tag without a CQE and reports when done. The
       drain waits for that report.
     - cpl (flush: twenty completions parked on a stalled function's CQ are
       released at its reset while another function keeps completing), and
       top_reset_parked (controller reset of a function with nine
       completions parked behind its full CQ, four commands held at the
       back end and data in flight, while another function runs)
   * - 2
     - A 4096 + 8 byte PI block exceeds the 4 KB chunk limit, and with
       512 + 8 byte blocks a block straddles the page at 4096. No chunk can
       end on both a block and a page boundary, so the transfer hangs.
     - critical
     - PI chunks hold whole blocks, exactly one when a block exceeds 4 KB,
       and may span host pages as several host segments.
     - pi (chunks of one 4096 + 8 block and of up to eight 512 + 8 blocks, in
       every mode and PI type) and top_pi_formats (4096 + 8 and 512 + 8
       blocks of every PI type, PRACT set and clear in both directions, at
       PRP1 offset 104h so blocks cross a page, and through fragmented SGLs
       whose 16-burst chunks end inside a block)
   * - 3
     - An SQ at the head of a ready list is deleted, re-created and rung. It
       is appended again while still linked, which cuts its neighbour out of
       the list for good. An SQ in service at delete also went back to
       queued.
     - critical
     - Ready lists are doubly linked and unlinked at delete and reset. An SQ
       in service when deleted goes idle, and the delete waits for idle.
     - fetch_arb (delete and re-create at head, middle and tail, and delete
       while in service)
   * - 4
     - SQEs already fetched from a deleting SQ were dropped at the parser
       although their CQ still existed, so they never got a CQE.
     - critical
     - They complete with Command Aborted due to SQ Deletion. Only a
       controller reset or FLR discards CQEs, and only of its own function.
     - cmd_parse (delete and reset: SQEs of a deleting SQ complete with SQ
       Deletion status), qctx (SQ delete with commands outstanding) and
       top_sq_delete (deletes with commands in the SQ, at the back end and
       completing, and deletes right behind a fetch read, with one CQE per
       fetched SQE checked by the model)
   * - 5
     - The back end sends a transfer for a tag and, one cycle later on a
       separate queue, its completion. The completion reaches the tag pool
       first, finds no transfer and posts the CQE before the data moves.
     - critical
     - Each source sends transfers and completions on one ordered queue, and
       a transfer is admitted and recorded in one step.
     - top_cpl_behind_xfer, and the message model ocn_queue_msg run by make
       model
   * - 6
     - At fetch position 60 of a page-aligned SQ with 8 entries posted, one
       read covers bytes 3840 to 4351 and crosses 512 B and 4 KB.
     - major
     - The fetch count is also limited to the entries before the next
       8-entry boundary.
     - sqe_fetch (every fetch alignment and wrap, with the read at position
       60), and the 512-byte check of the host AXI monitor in every top-level
       test
   * - 7
     - With an Arbitration Burst of one, each read carries one SQE and holds
       its slot for about L + 11 cycles, so two fetch slots give one command
       per 272 cycles against 142.
     - major
     - 32 fetch slots, with a default limit of 6 per function.
     - fetch_arb (limits) checks the per-function fetch limit and the 32 reads
       in all. top_throughput (one function, 64 SQs at depth 32, AB 0, the
       default fetch limit) measures 129.9 cycles per command. At the top
       level top_fetch_drr also runs three functions with a fetch limit of 32
       each and one SQE per read, paced by the 32 reads in all, and
       top_fetch_classes one function at limits of 12 and 6.
   * - 8
     - A saturating H2B function with 96 data reads keeps about 1,000 beats
       queued ahead of a light function's SQE fetch, which then waits about
       L + 1,044 cycles against L + 600.
     - major
     - Data reads are limited to 80 bursts and 24 KB in flight, which still
       covers full rate at the slowest host latency.
     - host_rd (data limits of 24 KB and 80 bursts, default and programmed)
       checks the cap. top_light_latency_writes measures the light
       function's 99.9th percentile at 818 cycles (L + 285) while another
       function keeps the host R channel 99.8% busy with H2B data.
   * - 9
     - A doorbell, a grant and an SQE arrival on three SQs in one cycle each
       rewrite one shared pointer word, and a stale fetch position written
       back refetches SQEs and duplicates CQEs. Head doorbells collide with
       completions the same way.
     - major
     - Tail, fetch position and consumed head sit in separate RAMs with one
       writer each. CQ head is kept apart from tail and phase, and head
       doorbells run in the completion pipeline.
     - sqe_fetch (doorbells, grants and arrivals meeting in one cycle), cpl
       (head doorbells and completions on one CQ in the same and adjacent
       cycles)
   * - 10
     - A completion held behind its transfer, or parked on a full CQ, has
       nowhere to keep DW0, DW1 and status.
     - major
     - A completion word RAM of one entry per tag, written when the
       completion arrives.
     - top_cpl_behind_xfer (completions held behind their transfers) and
       top_cq_shared (completions parked on a full CQ), with DW0 and DW1 of
       every CQE checked. The back end sends status 0 in both, and a held
       completion with an error status is checked only in tag_pool (random
       traffic).
   * - 11
     - An abort entry for a CID already at the back end never hits. The host
       reuses the CID and the stale entry aborts the new command. Entries
       that never hit fill the table.
     - major
     - An entry records the SQ tail at install and retires as not found
       once the fetch position passes it.
     - cmd_parse (abort of a command still in the SQ, of one already
       dispatched, and reuse of its CID), sqe_fetch (abort markers with the
       tail at install) and top_abort (abort of a command at the back end, of
       one waiting in the command queue, of one still in the SQ, and the
       aborted CID used again)
   * - 12
     - With every tag of a function held by I/O, its admin SQ cannot be
       fetched, so an Abort never reaches firmware.
     - minor
     - Tags set aside for the admin SQ of every function (see row 21).
     - fetch_arb (credits: the admin SQ is fetched while every I/O tag of the
       function is held), top_abort_tags_exhausted (an admin Abort
       fetched and run while every I/O tag of the function is held at the
       back end), and top_tag_partition (an Abort reaches firmware and
       completes while the function holds its reservation plus its cap of I/O
       tags at the back end)
   * - 13
     - The coalescing sweep needs both ports of the coalescing RAM while
       CQE events also use them.
     - minor
     - The sweep yields to CQE events and still visits every vector within
       2,048 cycles.
     - intr (sweep under load: a CQE event every cycle while 256 timers run
       out)
   * - 14
     - Coalescing counts from before an FLR survive it and fire an early
       interrupt after re-enable.
     - minor
     - Reset clears the function's coalescing state and FLR clears its PBA.
     - intr (clear: counts cleared by an FLR, and the first write after
       re-enable comes after exactly threshold + 1 CQEs) and
       top_flr_coalescing (three CQEs counted before an FLR, and the first
       write after re-enable on the fourth CQE)
   * - 15
     - A controller reset by CC.EN cleared AQA, ASQ and ACQ, which the NVMe
       base specification keeps.
     - minor
     - Only FLR and hardware reset return them to defaults.
     - regs (enable and disable, and FLR: AQA, ASQ and ACQ are kept across a
       controller reset and used by the next enable, and cleared by an FLR)
   * - 16
     - A delete invalidates the SQ while SQEs fetched from it are still on
       the way to the parser.
     - major
     - A delete marker follows those SQEs through the fetch engine and
       parser, and the outstanding count is checked after it passes.
     - sqe_fetch (delete: the marker arrives in the cycle after a read issues,
       with its data still out), cmd_parse (markers behind allocations) and
       top_sq_delete (the delete request offered in the cycle after the AR
       handshake of a fetch read of the SQ, three times)
   * - 17
     - Firmware holds an Asynchronous Event Request of a function when CC.EN
       is cleared. Firmware has no flush marker, keeps the tag, and the
       controller reset never ends.
     - critical
     - The flush marker of the function is also sent on the admin command
       queue behind earlier admin commands, and firmware must complete every
       tag of the function.
     - cmd_parse (delete and reset: the flush marker leaves on both the admin
       and the back-end queue behind the function's earlier commands) and
       fw_if (traffic: flush markers pass to firmware in order), and
       top_reset_admin_held (controller reset while firmware holds four AERs
       of the function and completes them only at its admin flush marker)
   * - 18
     - Admin and non-LBA commands have no host data length, so PRP2 is
       misread. A page-aligned 12 KB Get Log Page sent as three 4 KB
       transfers takes PRP2 as a data page, not a list.
     - critical
     - Every transfer request carries the command's total host length and
       direction. For commands that are not LBA based the first admitted
       transfer fixes them, later transfers must agree, and PRP decoding
       uses them.
     - tag_pool (random traffic: the first admitted transfer of an admin or
       non-LBA command fixes its length and direction, later ones must agree,
       and the tag context is read back after each), top_admin (a 4 KB
       Identify at a PRP1 offset, with PRP2 as a page) and top_admin_xfer_len
       (Get Log Page of 12 KB with PRP2 as a list, at offset 0 and 800h, and
       of 8 KB with PRP2 as a page, each returned in 4 KB transfers)
   * - 19
     - An SGL segment that points back to itself with zero-length data
       blocks is walked forever, and FLR cannot end the walk.
     - critical
     - A command fails with Invalid SGL Segment Descriptor after 16
       successive segment descriptors that supply no data, a walk stops when
       its function enters reset, and a function may use at most 4 of the 16
       list read slots.
     - sgl (loop: a segment pointing to itself, 15 and 16 segment descriptors
       without data, and a loop found in a later chunk, together with the
       reset and limit cases), top_sgl (15 and 16 segment descriptors without
       data, a segment linked to itself) and top_sgl_loop (a segment linked to
       itself with zero-length data blocks, then an FLR of that function with
       four such walks in flight while another function moves data, and at
       most 4 of its segment reads outstanding)
   * - 20
     - Byte-based DRR lets a tenant with fragmented SGLs take nearly all
       data-path time, because tiny bursts cost a few bytes each.
     - major
     - A chunk holds at most 16 host bursts, and each burst is charged at
       least 256 bytes.
     - top_sgl_fairness (one-byte SGL data blocks against 64 KB PRP reads at
       equal weight, the PRP function's host data bytes checked against the
       share the specification gives, and a third function's CQE and MSI-X
       writes against the light-function limit)
   * - 21
     - Two admin-only tags do not let an Abort be fetched. A burst of 8 admin
       SQEs needs 8 credits, and two AERs hold both tags.
     - major
     - Admin SQEs are granted one at a time, and every function has 6
       admin-only tags, the AER limit of 4 plus 2.
     - fetch_arb (credits: admin grants of one SQE from the admin-only pool,
       the admin SQ fetched with four admin commands held like AERs and every
       I/O tag held, and admin waiting while all 6 admin tags are held),
       top_abort_aer (an admin Abort fetched and run with four AERs held by
       firmware and every I/O tag held at the back end), and
       top_tag_partition at the top level (four AERs and one further admin
       command held by firmware with every I/O tag of the function held, an
       Abort still fetched and completed, and a seventh admin command fetched
       only after one of the six is released)
   * - 22
     - In the reduced build a function at half the DMA weight of another gets
       0.30 of the buffer-to-host bytes instead of 1/3. All 16 chunk ids of
       a direction are handed out ahead of only 16 host write slots, so the
       scheduler runs thousands of cycles ahead of the host, and chunks
       waiting for a list read are overtaken by later ones.
     - major
     - Each direction uses chunk ids in proportion to the slots that bound
       its pipe (16 at the default 64 write and 80 data read slots, never
       fewer than 4).
     - small/top_dma_drr (both directions at DMA weights 1:2 on the reduced
       build), top_dma_drr and top_fairness
   * - 23
     - A controller reset or FLR starts while list and data reads of the
       function wait in the host read port behind a stalled AR channel.
       They are still issued after the start, with no bound, so the drain
       waits on host reads of a function that no longer needs them.
     - major
     - List and data reads of a function in reset are dropped at the head
       of their client queue, keep their slot and order, and return zero
       data marked as failed. Only the 2 reads already in the AR register
       can be issued after the start.
     - host_rd (list and data reads held behind a stalled AR channel at a
       reset: 2 issued and 20 dropped, and a reset of one function under
       traffic from all), and the host monitor's limit of 2 reads of any
       client after a reset starts, in every top-level test
   * - 24
     - With WREADY held low and the CQE of slot 2 past its AW handshake only,
       a CQ head doorbell of 3 was taken, because the head was checked
       against the tail the completion engine had decided. The host cannot
       have seen that entry.
     - minor
     - ocn_cpl checks a head against the oldest CQE of the CQ whose beat the
       host W channel has not taken (o_cqe_w_sent from ocn_host_wr), and a
       head past it is an invalid doorbell, raised as EVT_CQ_DB_INVALID with
       the head kept.
     - top_cq_head_unwritten, cpl (unsent heads on two CQs), cpl_once_head_bmc
       and cpl_once_head_cover
   * - 25
     - The tag pool offered a free tag and accepted an allocation while
       i_rst_n was low.
     - minor
     - Both are held low by a flag registered from i_rst_n, from the edge
       that samples the reset, and asserted low in reset.
     - tag_pool (every ready and valid through reset), top_reset_parked,
       small/top_reset_parked, top_flr
   * - 26
     - A back-end completion naming tag 97 was seen at the tag pool's input
       before tag 97 was allocated in top_fetch_drr. The allocation waited
       in the parser's output queue while the tag pool held it off for output
       room. The intake lets no message pass a waiting allocation, so the
       design was right and the check was in the wrong place.
     - none
     - The check sits at the tag pool's pipeline entry, bound into every
       top-level test.
     - top_fetch_drr, top_random_1 to 3, top_random_full_1 and 2
   * - 27
     - At 8 host write slots the MSI-X client's cap of 16 wrapped to 0, so no
       MSI-X write could be issued, and at the reduced build's 16 slots the
       data and CQE caps of 56 and 24 exceeded the slots.
     - major at 8 slots
     - Data may hold seven eighths of the write slots, and CQEs and MSI-X
       writes 24 and 16 or every slot when there are fewer. Fewer than 8
       slots are refused at elaboration. A first fix that scaled all three
       caps cut the reduced build's CQE cap to 6, which kept tags from whole
       Arbitration Bursts, so the CQE and MSI-X caps are cut only to the
       slot count.
     - host_wr (slots held per client against its cap), top_throughput,
       top_coalescing, top_msix, small/top_coalescing, small/top_msix,
       small/top_arb_burst
   * - 28
     - The reduced build's data mover kept the queue depths of the default
       build, 330,714 cells at 4 functions and 16 write slots.
     - minor
     - The depths that follow the slot counts or the chunk ids in use are
       derived from them, and the SGL segment queues and the H2B write
       tracking were cut to their loops.
     - make synth TOP=ocn_dma OCN_LIST=rtl/ocn_small.f (292,852 cells),
       top_throughput, top_fairness, top_dma_drr, small/top_dma_drr
   * - 29
     - Three functions. A, at fetch weight 1 with no deficit left, waits for
       the refill, while C goes idle and comes back again and again and gets
       its whole quantum each time, so C is granted without limit before A's
       next grant.
     - major
     - A function keeps its deficit while idle, and the refill waits until
       no function that holds credits has deficit left and no grant is in
       service.
     - fetch_arb_service3_bmc (the earlier idle rule planted on a copy fails
       at step 11), top_fetch_service, top_fetch_refill
   * - 30
     - The SQE fetch read of function B failed (CSTS.CFS). Its SQs are still
       granted and fetch nothing, and each grant done refunded the whole
       charge, so B's deficit never ran out and A's refill never came.
     - major
     - The SQEs a grant did not fetch are handed back only at the next
       refill, and every grant keeps a charge of at least one SQE.
     - fetch_arb_service3_bmc (refunds added at once planted on a copy fails
       at step 13), top_fetch_error, small/top_fetch_error
   * - 31
     - An SQ deleted between pick and grant, or a function after an SQE
       fetch read error, fell outside the service proof's assumptions, which
       the bind module checks in every test, so top_sq_delete_race and
       top_fetch_error failed.
     - minor
     - The specification states both cases. A pop that finds its list
       changed answers the pick as a grant done refunding the whole grant,
       and the assumption that a function shows reading with a grant out is
       replaced by checks of grant dones and refunds.
     - top_sq_delete_race, top_fetch_error, small/top_fetch_error, and
       seed 33 of top_random_full, which no longer fails the assumption but
       fails the test's own stimulus check for PRP lists near a page end
   * - 32
     - Fetch weights 1, 2 and 4 with bursts of 1. A shared stall (the
       back-end command queue or the 32 SQE reads) leaves no function
       eligible, the refill fires, and functions 1 and 2 get a fresh
       quantum while function 3 still holds deficit, so the shares move to
       0.252, 0.326 and 0.422.
     - major
     - While no function is eligible, a function with SQs queued and
       deficit left holds off the refill.
     - top_fetch_drr (0.1430, 0.2860 and 0.5710), top_arb_burst,
       small/top_arb_burst
   * - 33
     - A control request, flush marker, free tag or queue broadcast offered
       to ocn_cmd_parse during reset saw its ready high, and so did an SQE in
       the first cycle of a hardware reset in mid-traffic, so the sender
       counted it as taken while the parser's state was held in reset.
     - major
     - Every ready of the parser is held low by a flag registered from the
       reset, as at every other port, and an assertion checks that none is
       high after an edge that samples the reset.
     - make gate UNITS=ocn_cmd_parse (the netlist reset check that found
       the first four), top_hw_reset and small/top_hw_reset (whose run
       with that assertion found the SQE ready), cmd_parse unit test
   * - 34
     - FLR of a function with host-bound data queued in the data mover and
       the host write port: about ten data writes of the function reached
       the host up to 110 cycles after the FLR started, a number only the
       queue depths limited.
     - major
     - The host write port drops data and CQE writes of a function in
       reset when they reach the head of their client queue, answering
       their slots itself, so at most the 2 writes in its AW register
       follow a reset start. MSI-X writes are not dropped.
     - host_wr unit test (reset phase), top_random_full seed 9,
       top_flr_aw_hold, top_flr_b_hold
   * - 35
     - MSI-X writes wait behind data bursts for the W channel while nearly
       every write slot is in use. The interrupt unit's queue of 4 decided
       writes fills, its sweep slows to one slot in three and then stops, so
       a coalescing timer fired up to 618 cycles after its bound.
     - minor
     - None in the RTL. The specification defines when MSI-X writes are
       held off at the host port, and the timing bounds exclude those
       intervals.
     - top_coalescing_aw_hold, top_coalescing_b_hold, top_random_full
       seeds 4 and 17
   * - 36
     - With the fetch arbiter's list unit in RAM and the selector's refill
       waiting two cycles after service ends, an unloaded doorbell after
       three grants was granted after 9 cycles against the budget of 8,
       because the service count fell in the list unit's write stage.
     - minor
     - The service count falls in the list lookup stage, in the cycle of
       the refund.
     - fetch_arb unit test (doorbell to grant latency)
   * - 37
     - A function at a fetch limit of 1 gets a grant of one SQE that was
       already fetched. The fetch engine reads nothing and returns the slot
       in the cycle of the grant done, so slot room rises while the service
       proof's assumption still counts the grant as holding its slot.
     - minor
     - None yet. The specification's rule on reads outstanding is met; the
       proof's assumption must count slot returns as the credit unit does,
       and its bind check with it.
     - top_random_full seed 26 (make test-seeds), which failed the bind
       check on the tree before the list unit moved to RAM and passes on
       later timing
   * - 38
     - With firmware holding its done queue, an SQ is created and a Read is
       rung on it. The tag pool admits the Read's allocation before the
       waiting create broadcast, whose count clear then erases it, so the
       SQ's count underflows at the release and a delete is never answered.
     - critical
     - A waiting SQ create goes ahead of every allocation and needs no
       output room. A pending allocation keeps the SQ's busy flag set.
     - tag_pool (create behind a held pool), top_sq_create_tags_held,
       lean/top_sq_create_tags_held
   * - 39
     - Firmware holds its event port while 15 functions raise doorbell
       events. The doorbell event queues fill and hold the BAR intake, so
       every BAR access of every function stops.
     - critical
     - Events are held as one pending bit per function and type in the
       doorbell unit and in the firmware port's event hub, which takes every
       source's event without waiting on firmware.
     - regs (t_evt_hold), fw_if (phase_evt_hold), top_evt_hold_bar
   * - 40
     - Firmware holds its done queue with six dones waiting. The tag pool
       admits nothing while any output queue is full, so no back-end
       transfer of another function moves, and the mirror holds.
     - critical
     - Each tag event needs room only in the queues it can push. A transfer
       end looks up its tag's source to need room in that source's done
       queue only.
     - tag_pool (done queues held), top_done_hold_sources
   * - 41
     - Weighted round robin with urgent at a fetch weight of 8. While the
       urgent SQ's read is in service it is off its list, and the rest of
       the function's deficit goes to the weighted classes.
     - major
     - A function that picked its urgent list offers none of its weighted
       classes until it has no grant in service.
     - fetch_arb (test_urgent), fetch_arb_urgent_bmc, top_wrr_urgent
   * - 42
     - MSI-X writes are backed up at the host. A CQE of a masked immediate
       vector waits for room in the send queue, so its PBA bit is set
       thousands of cycles late, and a decided write is issued after its
       vector is masked.
     - major
     - A firing adds to its vector's count of owed writes at once, and the
       mask is judged when the write enters the host port's AW register. A
       write not yet there when its vector is masked becomes its PBA bit.
     - intr (phase_mask_held), host_wr (MSI-X request taken only into the
       AW register), top_msix_mask_backlog
   * - 43
     - A function's MSI-X write waits behind every queued write of another
       function and their W beats, 1,541 to 2,049 cycles after its CQE's B
       response against the target of 1,133.
     - major
     - Owed writes are picked round robin over vectors, and an MSI-X AW no
       longer waits for the W beat of the write before it.
     - intr (phase_light), top_light_latency_reads,
       top_light_latency_writes, top_light_latency_read_data
   * - 44
     - BAR reads taken in the cycles before the acceptance of CTL_FLR
       return zero and a Message Data write is lost, because the FLR
       reaches the register unit two cycles later while the beats still
       wait in its stages.
     - major
     - Each beat records the FLR and reset state of its function at its
       handshake, and stage 2 blocks it by that record.
     - regs (t_flr_order, t_crst_order), top_flr_bar_edge
   * - 45
     - A PRP list read fails or a chain pointer has a page offset. The
       chunk fails from its first byte, so PRP1's page and the pages of the
       good entries are never moved.
     - major
     - The walker reports the index of the first entry it cannot
       translate, and the generator fails a chunk only from that page on.
     - prp (list read error after PRP1, chain pointer with an offset),
       top_prp_error_ahead, top_prp_chain
   * - 46
     - A segment of a zero-length data block, a bit bucket and a segment
       pointing at itself. The bit bucket restarts the count of segments
       without data, so the loop never fails.
     - minor
     - Only a data block of nonzero length restarts the count.
     - sgl (t_loop), top_sgl_bucket_count
   * - 47
     - Lean build, a BAR read of a reserved function window indexes the
       admin queue RAM out of range.
     - minor
     - RAM reads and per-function lookups are enabled only for a function
       below FUNCS, in the register unit, the firmware port and the
       interrupt unit's tick request.
     - regs (t_one_function), lean/top_bar_reserved_window
   * - 48
     - i_rst_n is driven low after a clock edge. Readies and valids of
       several ports fall in the same cycle, before any edge samples the
       reset, because units AND the reset into them.
     - minor
     - Units hold their readies low from a registered flag that falls at
       the edge that samples the reset.
     - top_reset_between_edges
   * - 49
     - Every unit port gets an input and an output delay of 30% of the
       period and no load, so a path from a flop of one unit through its
       output into a flop of another can take 140% of the period while
       both unit layouts pass. The false path from i_rst_n also hides its
       paths to outputs, and make synth passes on negative slack.
     - major
     - Input and output delays of 35% and 65% against a virtual clock
       carrying the insertion estimate, 2.04 fF on every output, the reset
       untimed only to register data pins, and make synth failing on
       negative slack. The unit paths that then failed are registered: the
       host write port's MSI-X ready and W readies, the interrupt unit's
       vector ranges and W beat, the completion engine's context lookup and
       the fetch engine's context lookup.
     - make synth TOP=<unit> on every unit, make synth, make pnr of
       ocn_rst_db_track, ocn_rst_err, ocn_be_if, ocn_host_wr, ocn_buf_axi
       and ocn_sqe_fetch
