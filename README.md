# Oconto-NVMe

Oconto-NVMe is the hardware command and data path of an enterprise NVMe SSD
controller, written in SystemVerilog. It sits between the PCIe controller's
AXI bridge, the firmware cores and the flash back end. The hardware owns the
NVMe queue mechanics: doorbells, submission queue fetch and arbitration, PRP
and SGL walking, data movement between host memory and the on-chip data
buffer with protection information, completions and MSI-X interrupts. Firmware owns admin command semantics and
the back end owns the media.

The block is sized for 64 controllers (one physical function and 63 virtual
functions), 1,024 I/O queue pairs and 1,024 MSI-X vectors assigned to
functions in ranges, 256 namespaces and 4,096 commands in flight, on a
256-bit data path at one 533 MHz clock.

## Block diagram

```
 BAR0 (AXI4 slave)                      host memory (AXI4 master, 256 bit)
        |                                  ^ reads             ^ writes
        v                                  |                   |
   +----------+  SQ tail  +-----------+  +---------+       +---------+
   | ocn_regs |---------->| sqe_fetch |->| host_rd |       | host_wr |
   +----------+           +-----------+  +---------+       +---------+
     |     |   notify ^    | SQEs  ^ grant  ^    ^ list      ^  ^  ^
     |     |          |    v       |        |    |           |  |  |
     |     |      +-----------+  +-------+  |  +---------+   |  |  |
     |     |      | fetch_arb |  | parse |  |  | ocn_prp |   |  |  |
     |     |      +-----------+  +-------+  |  +---------+   |  |  |
     |     |            ^ credits  |   |    |       ^ chunks |  |  |
     |     |            |          v   v    |       |        |  |  |
     |     |       +----------+  firmware  +----------+ data |  |  |
     |     |       | tag_pool |  back end  | ocn_dma  |------+  |  |
     |     |       +----------+  queues    +----------+ <-> buffer |
     |     |   completions |                  (AXI4 master)       |
     |     | CQ head       v                                      |
     |     +---------> +---------+  CQE writes -------------------+
     |                 | ocn_cpl |                                  |
     | MSI-X table     +---------+                                  |
     v                     | CQE posted                             |
   +----------+ <----------+            MSI-X writes -------------- +
   | ocn_intr |
   +----------+
   ocn_qctx: queue contexts   ocn_rst_err: controller reset, FLR, CFS
   ocn_fw_if, ocn_be_if: firmware and back-end queues
   ocn_sgl: SGL walks beside ocn_prp   ocn_pi: PI stage in both ocn_dma pipes
```

The units, their channels and the internal contracts are described in
doc/microarchitecture.rst. Everything seen at the ports, including the
register map and every message format, is specified in doc/interface.rst,
which the reference model and the top-level tests are written from. A C
register header for software is in sw/include/ocn_regs.h.

## Status

The default build instantiates every unit, with the SGL engine and the
protection-information unit in the data path. The build with SGL, PI and
virtualization left out (rtl/ocn_lean.f) serves one function and
instantiates neither unit. It completes a command with PSDT 01b with Invalid
Field in Command and refuses namespace formats with protection information.

The reduced build (rtl/ocn_small.f) has every unit and feature of the default
build at smaller sizes, set by defines over rtl/ocn.f: 4 functions, 8 I/O
queue pairs, 16 MSI-X vectors, 8 namespaces and 64 tags, with 8 SQE fetch, 8
list and 16 data read slots and 16 write slots. The sizes are the smallest
that still give several functions with their own queues, vectors and tag
reservations (24 admin-only tags and 40 I/O tags), and 8 namespaces are
kept because the PI test formats seven. It is the build that is placed and
routed, and its top-level tests run in seconds. doc/interface.rst (Clock,
reset and parameters) lists the defines and the rules that every
combination of sizes must meet, which ocn_top checks at elaboration.

Every feature below is shown end to end by a top-level test against the C
reference model, which compares every CQE, every byte in host memory and in
the buffer, and the interrupt counts. Unless a row says otherwise, one
function is used.

| Feature | Test |
|---|---|
| Enable by CC.EN, admin queue creation, CSTS.RDY | top_enable |
| Admin commands to firmware and their completions | top_admin |
| I/O CQ and SQ created by firmware control requests | top_io_queues |
| PRP read and write of one page | top_prp_page |
| PRP of two pages with a nonzero PRP1 offset | top_prp_two_pages |
| PRP list | top_prp_list |
| PRP list entered at page offset 0xFF0 chaining to further list pages, transfer ending mid-page, and a chain pointer with a page offset refused | top_prp_chain |
| CQ phase wrap, and SQ and CQ wraps at 2 and 4,096 entries | top_cq_wrap |
| CQ shared by three SQs filling while the host lags one slot | top_cq_shared |
| MSI-X delivery, masking and PBA | top_msix |
| Doorbell beyond the queue size ignored and raised as an event | top_db_range |
| CQ head doorbell past a CQE whose beat the host W channel has not taken, refused and raised as an event with the head kept | top_cq_head_unwritten |
| Completion sent right behind its transfer request | top_cpl_behind_xfer |
| Hardware reset in mid-traffic and at idle, access in the first cycle after each | top_hw_reset |
| Host read error on data, reported as Data Transfer Error | top_host_error |
| Controller reset and FLR of an idle function, each followed at once by an access | top_reset_alone |
| FLR of a VF with commands at the back end and data in flight, other functions compared and the light function's latency checked | top_flr |
| The drain rules of the queue protocol model (doorbells in flight at a reset or delete, no delete response during a reset) | top_drain_rules |
| A CQ head and an SQ tail doorbell written right before CC.EN is cleared, and an SQE fetch read of the function held at the host port behind another function's reads while the drain waits | top_drain_inflight |
| SQE fetch read and CQE write errors: CSTS.CFS and EVT_FATAL with the failing queue for that function only | top_fetch_error, top_cqe_error |
| Controller reset of one of two functions with completions parked on a full CQ, commands held at the back end and data in flight, CSTS.RDY falling at the end, a CC write right after it, AQA, ASQ and ACQ kept | top_reset_parked |
| Controller reset while firmware holds AERs, completed at the flush marker | top_reset_admin_held |
| Admin queue to firmware held full by i_fw_adm_ready over many functions, drained in bursts and single cycles, and a controller reset with commands queued | top_admin_backpressure (also small and lean) |
| PRP list commands of four functions keeping many transfers active, with chained lists, PRP1 offsets, out-of-order completions and varied host latency | top_prp_slots (also small, and lean as a known issue) |
| Normal and abrupt shutdown with CSTS.SHST under traffic | top_shutdown |
| Coalescing count cleared by an FLR | top_flr_coalescing |
| FLR taking over a controller reset, one flush marker per queue | top_flr_in_crst |
| SQ deletion with commands outstanding, right behind a fetch read, and the SQ made again | top_sq_delete |
| SQ tail doorbells from 16 cycles before to 16 after the SQ delete request, one CQE for every SQE read and none read behind the delete | top_sq_delete_race |
| CQ deletion refused while SQs are bound | top_cq_delete |
| Abort of commands in the SQ, queued and at the back end, with the I/O tags exhausted, with four AERs held, with the table full, and with the aborted CQE parked when its SQ is deleted | top_abort, top_abort_tags_exhausted, top_abort_aer, top_abort_busy, top_abort_sq_delete |
| List read, data write and data read errors | top_xfer_errors |
| Two errors of different kinds in one transfer, the first in host data order deciding the status | top_double_errors |
| Host read error on SGL descriptors read ahead, inside and outside the list reads the walk issues | top_sgl_ahead_error |
| MSI-X write error raised as an event | top_msix_error |
| Admin data of 12 KB and 8 KB in 4 KB firmware transfers | top_admin_xfer_len |
| Coalescing threshold, timer bound, disabled, time 0, shared vector and admin CQ | top_coalescing |
| Coalescing settings changed while a vector's timer runs: a longer time, time 0, and time 0 met by a held CQE | top_coalescing_change |
| Coalescing timers of eight vectors while another takes a CQE stream | top_coalescing_sweep |
| Coalesced firings under entry mask, function mask and MSI-X disable, with PBA | top_coalescing_mask |
| Invalid doorbells raised as events, and an AER completed with one | top_db_events |
| BAR0 accesses with several reads and writes outstanding, AW and W in either order, B and R held off, and reads of a word outstanding with writes to it, checked against every order the interface allows | top_bar_stress, and top_random_1 to 3 in the BAR driver's stress mode |
| Unloaded doorbell-to-dispatch latency | top_latency |
| SGL data blocks of odd address and length, segments ending in a last segment, bit buckets on reads, every SGL error status, commands moved in several transfers | top_sgl |
| SGL segment linked to itself failing with its status, and an FLR of that function with walks in flight while a second function runs | top_sgl_loop |
| One-byte SGL data blocks against 64 KB PRP reads at equal weight, and the CQE and MSI-X writes of a third, light function | top_sgl_fairness |
| PI types 1 to 3, 512 and 4096-byte blocks, PRACT 0 and 1 in both directions, each PRCHK bit, blocks spanning pages and split between SGL chunks, injected guard, application tag and reference tag errors | top_pi_formats |
| SGL commands and PI formats taken or refused as SGL_EN and PI_EN give, in the default and the lean build | top_sgl_pi_switches, lean/top_sgl_pi_switches |
| Lean build: enable, PRP read and write | lean/top_enable, lean/top_prp_page |
| Lean build: BAR read of a reserved function window reads zero | lean/top_bar_reserved_window |
| SQ created while firmware holds six transfer dones, a Read on it, and the SQ deleted right after the Read completes | top_sq_create_tags_held, lean/top_sq_create_tags_held |
| i_rst_n driven low between clock edges, with no ready or valid changing before the next edge | top_reset_between_edges |
| Weighted round robin with urgent at a fetch weight of 8, with no SQE read of another SQ while the urgent SQ has entries | top_wrr_urgent |
| MSI-X writes answered late with many owed: PBA set at each CQE of a masked vector, one write after its unmask, and no write of a vector masked while its write was owed | top_msix_mask_backlog |
| Owed MSI-X writes withdrawn to the PBA bit by i_func_mask or i_msix_en, held for 300 cycles or for one cycle, with one write after the level falls | top_msix_func_mask_owed, top_msix_enable_owed, top_msix_mask_pulse |
| Vectors unmasked by table writes while their withdrawn MSI-X writes still wait in the block, after one mask, after a mask, unmask and mask again, and with a CQE right after the unmask: one write for the pending bit and the PBA bit clear at once | top_msix_unmask_withdrawn, top_msix_unmask_remask, top_msix_unmask_cqe (each also lean) |
| Withdrawn MSI-X writes meeting the fall of i_func_mask or i_msix_en, with and without a table mask of the entries, and an FLR while they wait | top_msix_unmask_level, top_msix_unmask_level_enable, top_msix_unmask_level_mix, top_msix_unmask_level_mix_enable, top_msix_unmask_flr (each also lean) |
| PRP list read error and chain pointer with a page offset, with the bytes ahead of the error moved in both directions | top_prp_error_ahead |
| SGL segment looping through a zero-length data block and a bit bucket, failing at the 16th Segment descriptor | top_sgl_bucket_count |
| Reduced build: the tests above that fit its 4 functions, 8 queues, 16 vectors and 8 namespaces, among them enable, admin and I/O queues, PRP page, list and chain, CQ wrap and shared CQ, MSI-X, coalescing, controller reset, FLR, abort, SGL, PI and random traffic on three seeds (49 tests, all passing) | small/TEST in dv/tb/tests.list |

With two or more functions:

| Feature | Test |
|---|---|
| Per-function register views, queue and vector ranges, doorbells and MSI-X entries beyond a range, one function disabled and enabled while others run | top_func_views |
| Namespace attachment, NSID and LBA range checks, and MDTS, with failing commands kept from the back end | top_ns_isolation |
| Deficit round robin across functions by fetch weight | top_fetch_drr |
| Urgent served first, weighted round robin by class, round robin within a function | top_fetch_classes |
| Arbitration Burst, with a fetch limit of 2 so that the reduced build's tags cover whole bursts | top_arb_burst, small/top_arb_burst |
| Fetch service at four functions, with a function coming back from idle and tails rung with nothing to fetch, checked for every waiting function against the bound of doc/interface.rst (Arbitration and credits), the sum over the other functions of their fetch weight plus 7 SQEs | top_fetch_service |
| The same bound at three functions of unequal weight and bursts of up to 8, with functions going idle and coming back just before a refill and tails rung with nothing new to fetch | top_fetch_refill, small/top_fetch_refill |
| Weighted round robin classes charged by SQEs fetched | top_wrr_charge |
| Tag partition with shared overflow and cap, a stalled function starving only itself, admin-only tags | top_tag_partition |
| SQE fetch reads held at the host port by ARREADY when a controller reset or FLR starts, at most 2 issued after it (the host monitor counts the reads of every client after a reset in every test) | top_reset_fetch_hold |
| PRP list and SGL segment reads held at the host port by ARREADY when a controller reset or FLR starts, at most 2 reads of the function issued after it, the other function unaffected and the function usable again | top_reset_list_hold |
| FLR offered around the end of a controller reset, and a BAR write in the first cycle after an FLR response followed by a controller reset | top_reset_edges |
| Firmware holding its event port while 63 functions raise doorbell events, BAR0 and transfers of another function going on, and one event per function and type afterwards | top_evt_hold_bar |
| Firmware holding its done queue while the back end moves data, and the back end holding its done queue while firmware moves data | top_done_hold_sources |
| One source holding its done queue over 12 transfers that have ended while the other source's transfers move and end, and the source's own queue held back at 256 dones owed | top_done_hold_fw_full, top_done_hold_be_full, top_done_hold_fw_long, top_done_hold_owed_limit, lean/top_done_hold_one_func |
| BAR reads and MSI-X Message Data writes taken in the cycles around the acceptance of CTL_FLR | top_flr_bar_edge |
| BAR reads and writes taken before CTL_FLR's acceptance and held behind RREADY or BREADY across the FLR, handled as before it | top_flr_bar_rready, top_flr_bar_bready_unmask, top_flr_bar_bready_cc |
| FLR of one function while the host holds AWREADY, or holds its B responses, with that function's data, CQE and MSI-X writes waiting and two other functions running: at most 2 data or CQE writes after the start, MSI-X writes only for CQEs written before it, every write answered before the FLR response | top_flr_aw_hold, top_flr_b_hold |
| Coalescing threshold and timer of a vector while the host holds the CQE write responses, or holds AWREADY over the timer's window | top_coalescing_b_hold, top_coalescing_aw_hold |
| All 4,096 tags held over 64 functions, the next I/O and admin command refused by their credits, then every command released at once | top_tag_full_depth |
| Data mover deficit round robin in bytes by DMA weight, both directions | top_dma_drr |
| A flooding function and one never draining its CQ beside a light function | top_isolation |
| A light function issuing one 4 KB read at a time while another saturates the host W channel with 4 KB reads, its dispatch, CQE and MSI-X latencies held to the light-function limits | top_light_latency_read_data |
| Constrained-random traffic on fixed seeds: many functions and queues, queue sizes from 2 entries, lengths up to MDTS, PRP lists, random host latency, back-end completions out of order with transfers cut at random byte offsets, error statuses and back-pressure | top_random_1, top_random_2, top_random_3 |
| Constrained-random traffic over every feature on fixed seeds: CC.MPS 0 to 4 per function with PRP lists chained at each page size, SGLs of every descriptor type, PI types 1 to 3 and metadata without PI at 512 and 4096 bytes with PRACT 0 and 1 and random PRCHK in both directions, SQ and CQ deletes with commands outstanding, aborts, controller resets and FLRs of random functions while the others run, and coalescing thresholds and timers on random vectors | top_random_full_1, top_random_full_2, top_random_full_3 |

top_random_full now makes the first command with a PRP list, and every
tenth after it, enter its list in the last 8 entries of a list page and
chain over at least two list pages, so its own check that one command in
twenty does so holds on every seed. That changed the draws of every seed.
make test-seeds with COVERAGE=0 passes all 50 seeds on commit ba3b09b,
whose RTL, testbench and model are this tree's.

Tests that fail are listed in dv/known_issues.txt and under Known issues
below. Every unit also has its own testbench in dv/unit. Among them, qctx
holds an SQ delete marker until the tail doorbells in flight at its turn
have been notified, host_rd drops the SQE fetch, list and data reads of a
function in reset and answers its list and data reads as failed, sqe_fetch
makes up the SQEs of dropped fetch reads, pi and dma record the first of two
errors of one transfer in data order, rst_err takes an FLR in each of the
last two cycles of a controller reset, and regs absorbs into an FLR a
controller reset request raised during it.

make formal runs SymbiYosys on single units at four I/O queues and eight
tags (doc/formal.rst and doc/formal_fetch.rst). Five properties are proved
unbounded: the completion engine writes CQEs in slot order and never into a
full CQ (cpl_tail, by k-induction with the auxiliary invariants that it
needs, for one watched CQ created once), the tag pool holds a completion
while its transfer is with the data mover, hands out no transfer between
a completion request and its release, and admits a transfer end with the
source that owns its tag (tag_order), the tag pool hands a tag
out only when free, completes it once per allocation and passes the
completion context written at allocation (tag_pool_once), both by
induction over one cycle on the tag pool's invariants, the interrupt unit
writes no more MSI-X messages for a vector than it has taken CQE events
for it, and the fetch engine passes no SQE of an SQ behind its delete
marker. The others hold as bounded proofs from reset, each with the depth
given: the completion engine tells the interrupt unit only after a CQE's
write response (13 cycles), the parser takes one tag and gives at most one
command per SQE (15), the completion engine makes at most one CQE and one
release per completion request (13) and refuses a CQ head past a CQE whose
beat is not yet sent (13), the fetch arbiter grants no SQ after its delete
is reported idle (12) and picks no weighted class of a function while an
urgent grant of that function is in service (fetch_arb_urgent_bmc, two
functions with two grants out each, 30), the fetch engine reads only
granted SQEs of an SQ
and sends its delete marker only for its request with no grant out
(sqe_fetch_grant, 13), and the data mover ends a host-bound transfer only
after the write responses of all its bursts and a buffer-bound transfer
only after the buffer's write responses, and carries an error response to
its status (12 each). Bounded service is proved for the fetch arbiter at
two functions (30 cycles) and at three functions (20 cycles, with a cover
run that reaches a whole grant refunded, an idle function coming back and
a count equal to the bound), both in SQEs and grants with quanta and bursts
of at most 2, and for the data mover's byte deficit round robin at two
functions (30 cycles) and at three functions with charges, cuts and resets
(40 cycles, with a cover run that reaches a reset, a cut and a charge of
each function). Every property and assumption is also bound into the
top-level testbench as a concurrent assertion, so an assumption that the
rest of the design breaks fails a test.

## Measured results

Every figure is measured at the ports, as the specification's measured
targets define it, with the host latency drawn per request within 533 cycles
plus or minus 25% (write responses likewise), no back-pressure from the host
model and a back end that answers at once. All runs use seed 1, and every CQE,
data byte and interrupt of them is checked against the reference model.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded doorbell-to-dispatch latency, host latency 533 cycles | at most 581 cycles | 569 cycles | make test (top_latency) |
| Host data bytes of a PRP function against a one-byte-SGL function at equal weight, 30,000 cycles | the share in doc/interface.rst (Transfers) | 450,560 against 1,664 bytes (99.6%) | make test (top_sgl_fairness) |
| Host data bytes of a PRP function at four times the quantum of a 128-byte-SGL function, 30,000 cycles | at least the bound that the charge in doc/interface.rst (Transfers) gives for the SGL function's bytes, 546,304 in this run | 734,400 against 95,360 bytes | make test (top_sgl_fairness) |
| 4 KB random reads, one function, 64 SQs at depth 32: host W channel busy | at least 90% | 100.0% | make test (top_throughput) |
| the same: cycles per completed command | at most 142 | 129.9 | make test (top_throughput) |
| Light function doorbell to dispatch, 99.9th percentile, another function saturating reads with interrupts on every CQ | at most the latency of the command's own SQE read plus 600 cycles | 702 cycles, 274 over its SQE read | make test (top_light_latency_reads) |
| the same, completion message to the CQE's AW | at most 1,133 cycles | 85 cycles | make test (top_light_latency_reads) |
| the same, the CQE's B to the MSI-X write's AW | at most 1,133 cycles | 263 cycles | make test (top_light_latency_reads) |
| Light function doorbell to dispatch, 99.9th percentile, another function saturating writes with interrupts on every CQ | at most the latency of the command's own SQE read plus 600 cycles | 841 cycles, 313 over its SQE read | make test (top_light_latency_writes) |
| the same, completion message to the CQE's AW | at most 1,133 cycles | 15 cycles | make test (top_light_latency_writes) |
| the same, the CQE's B to the MSI-X write's AW | at most 1,133 cycles | 213 cycles | make test (top_light_latency_writes) |
| Light function doorbell to dispatch, 99.9th percentile, the light function issuing one 4 KB read at a time while another function saturates reads with interrupts on every CQ | at most the latency of the command's own SQE read plus 600 cycles | 702 cycles, 252 over its SQE read | make test (top_light_latency_read_data) |
| the same, completion message to the CQE's AW | at most 1,133 cycles | 62 cycles | make test (top_light_latency_read_data) |
| the same, the CQE's B to the MSI-X write's AW | at most 1,133 cycles | 287 cycles | make test (top_light_latency_read_data) |
| Light function doorbell to dispatch during an FLR of another function, worst of 16 samples | at most 1,133 cycles | 780 cycles | make test (top_flr) |
| Host data bytes per function, eight functions at equal DMA weight, four with 4 KB and four with 128 KB reads, 200,000 cycles | 12.5% plus or minus 1.5% each | 12.2% to 12.7% | make test (top_fairness) |
| Weighted round robin classes over 20,000 SQEs, weights 4, 2 and 1, share over weight share | 0.98 to 1.02 | high 1.000, medium 1.000, low 1.001 | make test (top_wrr) |
| Line and branch coverage of rtl/, over every test that passed | at least 90% of each | 97.9% of lines (1,337 of 1,366), 98.6% of branches (2,203 of 2,234) | make coverage |
| Cover points of doc/test_plan.rst hit, same run | all 116 | 116 | make coverage |

The throughput window is 40,000 cycles after 10,000 of warm-up. The
light-function figures come from 300 samples each, so their 99.9th
percentile by nearest rank is the largest sample. The light function issues
one Flush at a time, except in top_light_latency_read_data, and every CQ of
both functions has interrupts enabled. Fairness counts host W
data bytes only. The weighted round robin run keeps every SQ backlogged with
a tag cap of 128 and SQ sizes of 100, 124 and 128 entries, whose wraps cut
reads short of 8 SQEs.

top_throughput ends with a controller reset after its window, so the
commands still in flight end with the drain, and every CQE and byte written
before it is still compared with the model. top_wrr takes more than the two
minutes of CPU time aimed at for a top-level test (see Known issues). The
specified windows are kept. The figures and the coverage are from the
.ci/run of this tree described under Build and test.

## Synthesis

make synth runs the synthesis step of the stock OpenROAD flow for ASAP7 on
the full-size default build (syn/config.mk, Yosys with the slang front end),
then OpenSTA at the slow corner with syn/constraint.sdc. The design is mapped
hierarchically, each unit above the flow's keep size on its own and with the
flow's area script, because flat mapping with the speed script did not
finish in several hours. `make synth TOP=<module>` runs the same flow, config
and SDC on one unit.

The SDC gives one 533 MHz clock (1,876 ps) and times every port against a
virtual clock, io_clk, whose source latency of 10% of the period (187.6 ps)
stands for the clock tree's insertion delay at the flops of a neighbouring
unit. clk has the same latency as its ideal latency, so before clock tree
synthesis the two cancel. On every port the maximum input delay is 35% of
the period (656.6 ps) and the maximum output delay the other 65%
(1,219.4 ps), and every output drives 2.04 fF, four ASAP7 input pins of
0.51 fF (BUFx2 or DFFHQNx1 at the slow corner). Because the two maximum
delays add up to the period, a path from a register of one unit to a
register of another meets the clock when both units meet their own budgets,
and a path from an input straight to an output (in2out) has no time at all.
This also holds in a layout, where clk is propagated: a unit whose tree is
deeper than the estimate loses the difference on its register-to-output
paths and gains it on its input-to-register paths. For hold, an input is
taken to change no earlier than the insertion estimate after the edge, as
data from a flop on the same tree does at the slow corner, and an output
must not change within 5% of the period (93.8 ps) of the edge, which a small
tree and a flop's clock-to-output time give at the fast corner. A fixed
latency cannot follow the tree from one corner to the other, so hold is
checked within each unit and is not summed across a boundary.

The paths from the reset input to register data pins are left untimed in
make synth (OCN_RESET_UNTIMED), because the reset gets its buffer tree only
at placement. Its paths to outputs stay timed and are reported as in2out.
make synth prints the cell count, the area, the macro count, the worst setup
slack of each path group (reg2reg, in2reg, reg2out, in2out) and the failing
endpoints by unit and source unit, and one line per unit with its cells,
area and macros, where a unit is an instance in the top module of the
elaborated design. The slack is printed as synthesized and again after the
flow's electrical repair (repair_design), which without placement only
resizes gates and builds no buffer tree, so a net of hundreds of loads must
be split in the RTL. make synth fails when a figure or a unit's line is
missing, when the worst setup slack of any group after repair is negative,
and when any endpoint fails. The flow runs in `$(BUILD)/synth`, and the path
details are written to `$(BUILD)/synth/timing.rpt`.

### Full-size run

make synth of commit fa65a77, whose RTL is this tree's except for ocn_prp,
took 46 minutes beside two layouts and other builds, 39 of them in Yosys,
with a peak of 3.6 GB. It meets 533 MHz at the slow corner before placement.

| make synth, full-size default build | Figure |
|---|---|
| cells | 1,359,578 |
| area | 421,144.4 um2 |
| macros | 903 |
| worst setup slack, reg2reg, as synthesized and resized | +99.6 ps, +99.6 ps |
| worst setup slack, in2reg, as synthesized and resized | +376.3 ps, +423.8 ps |
| worst setup slack, reg2out, as synthesized and resized | +167.0 ps, +167.0 ps |
| in2out | no paths |
| failing endpoints after resizing | 0 |

| Unit | Instance | Cells | Area (um2) | Macros |
|---|---|---|---|---|
| ocn_dma | u_dma | 366,934 | 114,325.3 | 244 |
| ocn_fetch_arb | u_fetch_arb | 229,337 | 31,377.6 | 12 |
| ocn_intr | u_intr | 89,125 | 20,475.0 | 32 |
| ocn_tag_pool | u_tag_pool | 88,061 | 97,756.4 | 317 |
| ocn_qctx | u_qctx | 74,451 | 27,910.3 | 68 |
| ocn_prp | u_prp | 72,027 | 11,078.3 | 7 |
| ocn_regs | u_regs | 64,987 | 9,244.8 | 4 |
| ocn_host_rd | u_host_rd | 63,904 | 25,675.2 | 64 |
| ocn_fw_if | u_fw_if | 49,146 | 9,760.7 | 12 |
| ocn_cmd_parse | u_cmd_parse | 48,867 | 9,488.5 | 9 |
| ocn_cpl | u_cpl | 48,201 | 30,154.7 | 88 |
| ocn_sgl | g_sgl.u_sgl | 40,169 | 11,430.3 | 23 |
| ocn_rst_err | u_rst_err | 40,167 | 4,769.6 | 0 |
| ocn_sqe_fetch | u_sqe_fetch | 30,394 | 6,321.1 | 8 |
| ocn_host_wr | u_host_wr | 24,103 | 3,153.7 | 0 |
| ocn_buf_axi | u_buf_axi | 13,901 | 3,393.8 | 5 |
| ocn_be_if | u_be_if | 7,683 | 3,883.6 | 10 |
| ocn_rst_db_track | u_db_track | 5,600 | 725.8 | 0 |
| ocn_top's own cells | | 2,521 | 219.7 | 0 |

ocn_prp now keeps the slot state that only its walker reads in register
files, and its unit run below gives 39,514 cells in place of the 72,027 of
this table. The counts of a unit whose RTL is unchanged differ from one run
to the next by up to 5% (ocn_regs 83,792 and 85,872 in two runs of earlier
trees, ocn_host_rd 60,666 and 63,904), so unit counts are not exact.

The worst reg2reg path runs in the event hub of ocn_fw_if, from the type of
its stage 1 event into the pending flags. The tag pool's two done queues of
256 entries are RAM macros. The write mask of the CQ metadata RAM of ocn_qctx is not among the
five worst paths printed here, but its last gate drives 23 mask pins, and
because the flow builds no buffer tree before placement, that net must be
split or buffered before ocn_qctx is laid out at full size. The write of the
pending and the kept event info in ocn_fw_if, which would drive 32 macro mask
pins from one gate, leave from registers.

### Unit runs

make synth TOP=<unit> was run on every unit except ocn_rst_db_track, whose
full-size netlist is about 5,500 cells. The units whose RTL has not changed
since commit 0d3b025 were run on that commit, and the others on this tree's
RTL. The mapping of deep arrays to macros changes the full-size netlists of
ocn_dma, ocn_regs, ocn_fw_if and ocn_cpl only, and these four were run
with it. The runs of ocn_intr, ocn_tag_pool, ocn_rst_err, ocn_prp and those
four used this tree's SDC, and the others the SDC before the io_clk latency was
added, which does not change synthesis figures, because the two latencies
cancel with ideal clocks (make synth TOP=ocn_be_if gives the same slack with
both, to 0.1 ps). Slack is resized, in ps, per path group. The worst in2reg path of
ocn_intr runs from i_func_rst into its count of queued CQE events per
function.

| Unit | RTL of | Cells | reg2reg | in2reg | reg2out | in2out | Failing endpoints |
|---|---|---|---|---|---|---|---|
| ocn_dma | this tree | 365,767 | +152.8 | +378.0 | +285.7 | no paths | 0 |
| ocn_fetch_arb | this tree | 229,782 | +266.4 | +288.5 | +336.4 | no paths | 0 |
| ocn_intr | this tree | 89,328 | +102.7 | +35.9 | +409.4 | no paths | 0 |
| ocn_tag_pool | this tree | 88,462 | +449.4 | +315.0 | +242.7 | no paths | 0 |
| ocn_qctx | 0d3b025 | 74,326 | +58.0 | +52.2 | +59.7 | no paths | 0 |
| ocn_regs | this tree | 65,345 | +594.9 | +166.1 | +119.1 | no paths | 0 |
| ocn_host_rd | 0d3b025 | 60,269 | +364.1 | +268.0 | +271.1 | no paths | 0 |
| ocn_cmd_parse | 0d3b025 | 48,343 | +915.4 | +727.8 | +206.4 | no paths | 0 |
| ocn_fw_if | this tree | 48,034 | +159.9 | +682.6 | +286.7 | no paths | 0 |
| ocn_cpl | this tree | 47,737 | +435.9 | +175.5 | +83.4 | no paths | 0 |
| ocn_sgl | 0d3b025 | 40,262 | +1,034.6 | +764.2 | +212.8 | no paths | 0 |
| ocn_rst_err | this tree | 40,196 | +789.5 | +311.4 | +383.0 | no paths | 0 |
| ocn_prp | this tree | 39,514 | +327.8 | +595.1 | +251.4 | no paths | 0 |
| ocn_sqe_fetch | this tree | 30,549 | +858.6 | +454.4 | +254.8 | no paths | 0 |
| ocn_host_wr | this tree | 23,226 | +748.6 | +289.5 | +389.9 | no paths | 0 |
| ocn_buf_axi | 0d3b025 | 13,891 | +920.8 | +631.1 | +330.9 | no paths | 0 |
| ocn_be_if | 0d3b025 | 9,313 | +1,173.8 | +615.9 | +451.2 | no paths | 0 |

The selector is the largest part of ocn_fetch_arb (u_sel, 131,381 cells),
ahead of its credit unit (44,314), its configuration (29,665) and its list
unit (23,055, with all 12 macros). The data mover's largest parts are its
H2B pipe (112,008), its B2H pipe (83,582) and its two schedulers (79,581
and 78,533).

### Reduced build

The whole reduced build was last synthesized at commit 4178226, where `make
synth OCN_LIST=rtl/ocn_small.f` gave 774,741 cells, 130,887.7 um2 and 91
macros with no failing endpoint. The data mover was 43% of it, because the
256-bit data path and the fixed-depth FIFOs and reorder buffers do not
shrink with the sizes. doc/microarchitecture.rst (Queue depths of the data
path) gives every queue of the data mover, the host ports and the buffer
port its depth and the loop it covers, and the depths that follow the slot
counts or the chunk ids are derived from them. `make synth TOP=ocn_dma
OCN_LIST=rtl/ocn_small.f` gave 292,852 cells and 4 macros with +186.2 ps of
reg2reg slack on a tree whose scheduler differed from this one in its list
update only. The SGL and PRP segment queues fall below the 4,096-bit limit
of the RAM wrappers at these sizes and are flops, about 19,000 cells for
each SGL queue and 8,700 for each PRP queue. `make synth TOP=ocn_prp
OCN_LIST=rtl/ocn_small.f` gives 35,808 cells and 10 macros with +317.7 ps of
reg2reg slack and no failing endpoint. Of these cells 24,081 are in ocn_prp
outside its instances, 7,768 in its walker and 3,039 in its segment
generator. Its 32 cursor slots and their windows of 16 entries do not shrink
with the sizes.

### RAM macros

With OCN_RAM_MACROS defined, as syn/config.mk does, the RAM wrappers build
every array over 4,096 bits, and every array over 1,024 bits with 32 or
more words, from the platform's macros, and keep smaller arrays as flops.
The read multiplexer of a flop array grows with its depth, so a deep array
of 1 to 4 kbit took 5,000 to 17,000 cells as flops. ocn_ram_1r1w uses the register files (128x64, 64x64 and
32x46) and ocn_ram_1rw the single-port SRAMs (256x32, 256x256, 2048x39 and
128x64). ocn_ram_1rw takes one access per cycle. A read returns its word in
the next cycle and holds it until the next read, and a write leaves the read
data unchanged. The macro that needs the fewest instances is chosen, the
array is banked by depth and sliced by width, and in the register files
words narrower than half a row are packed into one row and written through
the bit mask. Every bank gets its own copy of the row address and the write
mask, gated by its select, and every group of 8 banks its own copy of the
write data, because nets into macro pins are not buffered before placement.
Simulation models of these macros are in syn/models. The lib_ram_macro unit
test runs the mapped wrappers at eleven shapes against a plain array and
checks the macro, bank, slice and packing chosen for each.

## Place and route

make pnr runs the stock OpenROAD flow for ASAP7 from synthesis to its final
report, with the config and SDC of make synth (syn/config.mk and
syn/constraint.sdc, see Synthesis), unit by unit at the reduced sizes
(rtl/ocn_small.f unless OCN_LIST names another build). The reset is timed
here, because placement builds its buffer tree. Timing is checked at the WC
and BC corners, and the RAM wrappers map their larger arrays to the
platform's macros (OCN_RAM_MACROS). At the end of the final report
syn/pnr_report.tcl writes the signal nets without a wire and the worst setup
and hold slack of each corner. scripts/pnr.sh prints these figures and the
router's DRC count from the detailed-route log and 5_route_drc.rpt, and a
layout fails when a report or one of its lines is missing, when a net is
unrouted, on any DRC violation, or on negative slack.

The layouts are listed in syn/pnr_units.txt, one a line, by a name, the
module and any parameter that differs from the module's default. Plain
`make pnr` runs every layout of the list, PNR_JOBS at a time (1 unless
set), then checks that every unit of ocn_top is laid out or is listed with
the reason it is not, and closes with a line `N passed, N failed`. It fails
when a layout fails or a unit is not laid out. `make pnr TOP=<name>` runs
one layout, and a module that the list does not name is laid out with its
default parameters. Each layout runs in `$(BUILD)/pnr/<name>`.

The whole reduced build does not fit a layout on this machine. At commit
4178226 `make synth OCN_LIST=rtl/ocn_small.f` gave it 774,741 cells, and a
layout of the whole reduced build of commit efcbd49 ran for 9.9 hours and
stopped in global routing with 15.95% of its routing overflowed. The
detailed router alone took 10.8 to 17.1 GB for units of 30,000 to 43,000
cells (ocn_cpl 10.8 GB, ocn_cmd_parse 15.7 GB, ocn_tag_pool 16.1 GB, ocn_sgl
17.1 GB when it was stopped), so layouts must run one at a time on a machine
of 24 GB. Two or three layouts side by side here had their detailed routing
stopped by the kernel for lack of memory.

Hold repair runs with 25 ps of margin (HOLD_SLACK_MARGIN), because the hold
slack of a register file data pin of ocn_cpl fell by 14.4 ps from global to
detailed routing and left it 4.4 ps short with a margin of 10 ps. Hold
repair at the data pins of the RAM macros, whose hold time is 50 ps, needs
more buffers than the flow's default cap of 20% of the instances, so
syn/pnr_repair.tcl lets the repair steps of clock tree synthesis and global
routing insert up to 60%. No layout here uses an ECO or a metal change.

The table gives the last layout of each unit, with the commit it ran on. The
RTL of each unit on that commit is this tree's, except for ocn_fw_if (see
below). The layouts on commits before fe84922 ran with a hold margin of 10
ps and have not been run again since the margin was raised to 25 ps. The
mapping of deep arrays to macros does not change their netlists. The layouts
of ocn_cpl, ocn_prp, ocn_cmd_parse, ocn_tag_pool and ocn_sgl used this
tree's config and SDC. Hold repair inserted 4,503 buffers in ocn_be_if,
5,111 in ocn_buf_axi, 1,947 in ocn_cpl, 6,849 in ocn_prp and 4,825 in
ocn_cmd_parse and 10,237 in ocn_tag_pool, most of them on paths into
register file data pins.

| make pnr TOP= | Commit | Cells after synthesis | Signal nets, unrouted | Router DRC | WC setup, hold | BC setup, hold | Detailed route, peak memory | Result |
|---|---|---|---|---|---|---|---|---|
| ocn_rst_db_track | 980201b | 932 | 946, 0 | 0 | +564.3 ps, +104.1 ps | +714.3 ps, +18.9 ps | 2.5 min, 1.3 GB | pass |
| ocn_rst_err | d9873eb | 2,141 | 2,368, 0 | 0 | +410.7 ps, +85.3 ps | +648.1 ps, +29.2 ps | 5.5 min, 1.3 GB | pass |
| ocn_be_if | 980201b | 9,034 | 16,678, 0 | 0 | +305.2 ps, +66.5 ps | +552.1 ps, +25.2 ps | 36 min, 6.3 GB | pass |
| ocn_host_wr | 980201b | 9,844 | 11,962, 0 | 0 | +219.8 ps, +42.4 ps | +547.1 ps, +43.5 ps | 25 min, 4.2 GB | pass |
| ocn_buf_axi | 980201b | 13,891 | 20,812, 0 | 0 | +65.9 ps, +76.2 ps | +400.2 ps, +5.5 ps | 42 min, 7.4 GB | pass |
| ocn_sqe_fetch | 2052af7 | 18,942 | 21,354, 0 | 0 | +69.7 ps, +52.4 ps | +439.5 ps, +1.1 ps | 26 min, 7.4 GB | pass |
| ocn_fetch_arb | 2052af7 | 18,342 | 18,062, 0 | 0 | +267.1 ps, +56.7 ps | +552.5 ps, +38.1 ps | 25 min, 6.2 GB | pass |
| ocn_intr | 7dc637d | 28,746 | 28,887, 0 | 0 | +182.2 ps, +66.9 ps | +549.1 ps, +32.2 ps | 47 min, 10.5 GB | pass |
| ocn_regs | d9873eb | 22,665 | 23,319, 0 | 0 | +68.4 ps, +57.5 ps | +435.4 ps, +24.8 ps | 26 min, 8.4 GB | pass |
| ocn_host_rd | 2052af7 | 26,343 | 37,853, 0 | 0 | +52.3 ps, +73.4 ps | +396.0 ps, +27.8 ps | 47 min, 14.9 GB | pass |
| ocn_qctx | 2052af7 | 25,050 | 25,659, 0 | 0 | +210.8 ps, +69.0 ps | +519.5 ps, +33.0 ps | 12 min, 9.6 GB | pass |
| ocn_cpl | fe84922 | 29,571 | 31,683, 0 | 0 | +39.0 ps, +59.6 ps | +399.0 ps, +9.8 ps | 52 min, 10.8 GB | pass |
| ocn_prp | 44950d6 | 35,808 | 43,157, 0 | 0 | +50.0 ps, +94.8 ps | +453.3 ps, +24.4 ps | 70 min, 14.7 GB | pass |
| ocn_cmd_parse | fe84922 | 42,945 | 48,493, 0 | 0 | +101.0 ps, +79.0 ps | +464.3 ps, +40.4 ps | 57 min, 15.7 GB | pass |
| ocn_tag_pool | fe84922 | 38,107 | 50,288, 0 | 0 | +41.2 ps, +54.9 ps | +393.1 ps, +24.0 ps | 61 min, 16.1 GB | pass |
| ocn_sgl | fe84922 | 32,758 | not routed | | | | stopped at 17.1 GB | no result |
| ocn_fw_if | a variant, see below | 48,509 | not routed | | | | | fail (clock tree synthesis) |

ocn_dma is not laid out, and plain make pnr reports it as failed.
`make synth TOP=ocn_dma OCN_LIST=rtl/ocn_small.f` gives 228,604 cells and
10 macros (its H2B pipe 85,259, its B2H pipe 72,822), about five times what
the detailed router of one layout can hold here. Its parts cannot be laid
out against the unit budgets either, because the handshakes between them
are not registered and a path from an input straight to an output has no
time under the SDC. A layout of ocn_dma_done with BUF_SIDE set failed WC
setup by -189.2 ps on such a path (i_trk to o_err_q_tag), and make synth
of ocn_dma_front and ocn_dma_pack at reduced sizes fails by -234.6 ps and
-441.9 ps in the in2out group. Laying the data mover out needs either a
machine with several times the memory or registered handshakes between its
parts, which would change its timing at the ports of those parts.

ocn_fw_if stops in clock tree synthesis. In its last layout (a version of
the unit with its admin command registered ahead of the RAM queue, which
is not in this tree) the tree reached the flops 361.5 ps after i_clk at BC
and 508.7 ps at WC, against the 187.6 ps that the SDC allows for the tree
of the neighbouring unit, so an input bit written straight into a flop had
-272.1 ps of hold slack. Hold repair inserted 20,729 buffers for the more
than 1,000 input bits of the unit, and detailed placement could not place
17 of them. An earlier layout, with a hold margin of 10 ps and the RTL
before this tree's kept-info write, stopped the same way after 17,331
buffers. No layout of this tree's ocn_fw_if has been run. The variant
was not kept, because it did not reach a layout and added two cycles to
the admin path.

The detailed routing of ocn_sgl was stopped by the kernel at 17.1 GB,
59 minutes in, while two other layouts ran, and has not been run again.
The detailed routing of ocn_tag_pool was stopped the same way twice, at
12.2 GB beside two other layouts and at 15.0 GB beside a .ci/run, before
the run in the table.

make gate runs the netlists of the units of the reduced build, each
synthesized on its own with `make synth TOP=<unit>
OCN_LIST=rtl/ocn_small.f`, in two checks. Both simulate the platform's
standard cells with models that Yosys writes from their liberty files, and
the RAM macros with the models in syn/models. The reset is left untimed by
synthesis, which does not matter in simulation.

The reset check writes a harness from each netlist's ports and runs it in
Icarus from unknown state, with valid inputs held low, ready inputs
following the reset and data inputs left unknown. Every valid and ready
output must be low from the third reset cycle, and every control output
must be known for 64 cycles after the reset. A control output is any output
that is not the payload of a valid, that is an output whose name, after its
i_ or o_ prefix, begins with the name of a valid port (o_fetch_fatal_qid
beside o_fetch_fatal_valid, or o_db_ctx_rd_data answering
i_db_ctx_rd_valid). The check fails on copies of the netlists of
ocn_rst_db_track, ocn_rst_err, ocn_be_if, ocn_buf_axi, ocn_host_wr and
ocn_sqe_fetch (the last before its context lookup was registered) whose
reset pins are tied high.

The top-level check builds the testbench of the reduced build in Verilator
with the netlists of GATE_NETLISTS in place of their RTL and runs one test
(GATE_TEST, top_enable unless set) against the reference model. The glue
logic of ocn_top stays RTL. The testbench's assertions and cover points that
are bound inside the units, or that read signals inside them, are left out,
because the netlists do not have those signals. The C++ is compiled at -O0.

The twelve units laid out above were checked with `make gate
UNITS=<units>` on commit 7dc637d, whose RTL is this tree's, and GATE_NETLISTS
set to the same twelve. The netlist of ocn_intr was synthesized from that
commit and the others from commit 5d0464f, whose RTL of those units is the
same. The other units ran as RTL.

| Netlist | Cells | Ports | Control outputs checked | Reset check |
|---|---|---|---|---|
| ocn_rst_db_track | 932 | 8 | 2 | pass |
| ocn_rst_err | 2,141 | 51 | 12 | pass |
| ocn_be_if | 9,034 | 21 | 7 | pass |
| ocn_host_wr | 9,844 | 49 | 13 | pass |
| ocn_buf_axi | 13,891 | 46 | 10 | pass |
| ocn_sqe_fetch | 18,942 | 47 | 14 | pass |
| ocn_fetch_arb | 18,342 | 34 | 9 | pass |
| ocn_intr | 28,746 | 39 | 11 | pass |
| ocn_regs | 22,665 | 73 | 16 | pass |
| ocn_cpl | 29,571 | 49 | 15 | pass |
| ocn_host_rd | 26,343 | 50 | 14 | pass |
| ocn_qctx | 25,050 | 45 | 11 | pass |

small/top_enable with the twelve netlists (205,501 cells) passes against
the reference model.

ocn_sgl, ocn_cmd_parse, ocn_tag_pool and ocn_dma were checked on commit
fe84922, whose RTL of these units is this tree's, with make gate and
GATE_NETLISTS set to the first three. small/top_enable with those three
netlists (113,810 cells) passes, and so do small/top_prp_page and
small/top_sgl with them and the netlists of ocn_dma_align and ocn_pi, which
have no parameters and stand in for both pipes. The check fails on copies
of the ocn_sgl, ocn_cmd_parse and ocn_tag_pool netlists whose reset net is
tied high, and on a copy of ocn_sgl with only the reset of its emitter tied
high. The netlists of ocn_prp and ocn_fw_if were checked on the same commit,
whose RTL of these two units is older than this tree's, so they are not in
the table.

| Netlist | Cells | Ports | Control outputs checked | Reset check |
|---|---|---|---|---|
| ocn_sgl | 32,758 | 15 | 4 | pass |
| ocn_cmd_parse | 42,945 | 36 | 11 | pass |
| ocn_tag_pool | 38,107 | 48 | 14 | pass |
| ocn_dma | 228,604 | 61 | 20 | pass |

The reset check of a part of ocn_dma is not a check of the unit, because
the parts face logic inside ocn_dma rather than registers. ocn_dma_pack and
ocn_pi pass it, and ocn_dma_sched, ocn_dma_align and ocn_dma_front fail it,
with a ready output high in reset that follows from reset state
combinationally or an output that follows an input the harness leaves
unknown. The whole ocn_dma netlist passes.

## Build and test

The test command is `bash .ci/run`. It installs what is missing, then runs
the targets below and closes with one line `N passed, N failed`.

| Target | What it does |
|---|---|
| make lint | Verilator -Wall and slang on the default build, the build with SGL, PI and virtualization left out (rtl/ocn_lean.f) and the reduced build (rtl/ocn_small.f); waivers with reasons in rtl/lint_waivers.vlt |
| make test | every unit test and every top-level test in dv/tb/tests.list, Verilator with assertions and coverage on, random initial state, fixed seed, and the reference model on its own cases in dv/cases (model_cases) |
| make elab | Yosys (read_slang) on the three builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| make coverage | the coverage data left by make test merged with verilator_coverage, the figures of rtl/ printed per unit and the cover points of doc/test_plan.rst checked; fails below 90% of lines or of branches, on a cover point not hit that dv/coverage_misses.txt does not list, on a test that did not pass, and on missing or stale data |
| make formal | every SymbiYosys proof in dv/formal, each in its own folder under build/formal, JOBS at a time and each under FORMAL_TIMEOUT seconds (600 unless set); a failure, an error, a time-out or an undecided proof fails |
| make mutants-ci | the drawn RTL mutants of the units listed in dv/mutants/enabled.txt (deliberate test bugs, applied only to copies) |
| make test-seeds | top_random_full on seeds 1 to 50, JOBS at a time, with a pass and fail count (SEEDS and SEED_TEST pick others), outside CI |
| make formal-open | the unbounded proofs in dv/formal/open, which have not closed, each under FORMAL_OPEN_TIMEOUT seconds (1,800 unless set), outside CI |
| make model | the two Murphi models in dv/murphi (outside CI; needs the rumur package) |
| make synth | synthesis of the full-size default build for ASAP7 in the stock OpenROAD flow, then OpenSTA at 533 MHz at the slow corner, failing on negative setup slack (outside CI; needs the flow in FLOW_HOME) |
| make pnr | the stock OpenROAD flow for ASAP7 from synthesis to the final report on every layout of syn/pnr_units.txt at reduced sizes, one at a time unless PNR_JOBS is set, or on one with TOP=<name>, then the routing, router DRC and slack figures at both corners of each and a pass and fail count, failing also on a unit of ocn_top that is not laid out (outside CI) |
| make gate | the reset check of every unit netlist of the reduced build from unknown state in Icarus (UNITS=<module> for some), then one top-level test (GATE_TEST, top_enable unless set) in Verilator with the netlists of GATE_NETLISTS in place of their RTL, outside CI |

make test runs its builds and tests in one queue of JOBS slots (JOBS is the
number of cores unless set). The three top-level builds go first, then the
unit tests with the largest sources first, then the top-level tests in
falling order of their watchdog time, each waiting for its build. A test
named lean/TEST or small/TEST runs TEST on the lean or the reduced build.
The Verilator run-time library is compiled once per build folder and linked
into every testbench. Generated C++ is compiled at -O1 for the top level
and for the unit testbenches that run for ten seconds or more (dma,
fetch_arb, pi and sgl, each set by a -MAKEFLAGS line in its tb.f). The
other unit testbenches run for under a second and are compiled at -O0,
which halves their build and leaves their coverage data unchanged. Code
that Verilator marks as run once is compiled at -O0 everywhere. The top
level is compiled in 8 groups and a unit testbench in 2, in the mutant
copies too. ccache, which .ci/run installs, keeps the objects in
build/ccache. A mutant copy still recompiles every group that its line
touches, and in four of twelve sampled rows the line also changed the root
header that every generated file includes. Tracing is off and random
initial state stays on. Every build counts Verilator's line, branch and user
coverage points in rtl/ (toggle coverage is off, and the unit testbenches'
own lines are left out by dv/tb/tb_coverage.vlt), so each test leaves
build/test/NAME/coverage.dat, and make coverage, run after make test, only
merges and checks these files. Every build and run leaves its wall and
processor time beside its log (build.time, run.time), and make test prints
the totals. The mutant runs build without coverage (COVERAGE=0). make lint
and make elab check their three file lists side by side.

A top-level test with a second column in dv/tb/tests.list fails as a watchdog
once its run passes that simulated time, which is three times that of its
passing run at seed 1. A mutant run fails the same way at twice the
simulated time of its test's passing run on the clean tree, which is taken
from make test unless a source file is newer. TEST_TIMEOUT (1,800 s of wall
time) stays as a backstop. It was 600 s until top_cq_wrap reached it in a
two-core run.

.ci/run prints the wall and CPU time of each target. The figures below are
from one .ci/run of commit 608025c, this tree less its later README edits,
on a fresh clone with an empty HOME, with JOBS=4 and no pinning, while a
layout (detailed routing of ocn_tag_pool, 4 threads) ran beside it.

| Target | Wall time | CPU time (user and system) |
|---|---|---|
| make lint | 29 s | 54 s |
| make test (205 passed, lean/top_prp_slots failing as listed) | 2,025 s | 8,733 s |
| make elab | 72 s | 145 s |
| make coverage | 24 s | 23 s |
| make formal (33 proofs) | 307 s | 812 s |
| make mutants-ci (48 killed, 2 proved equivalent, 2 waived) | 618 s | 2,386 s |
| whole .ci/run, closing with 297 passed, 0 failed | 51.3 min | 202.6 min |

The two-core figures are of commit f1ce2b2: pinned to two cores with
JOBS=2 on its own fresh clone, it closed with 292 passed, 0 failed in
100.5 minutes of wall time (make test 4,167 s, make mutants-ci 1,074 s, make
formal 641 s) and 194.2 minutes of CPU time, while another .ci/run and make
gate shared the machine for its first 55 minutes. It has not been repeated
on this tree, whose CPU time is about the same.
Building the unit testbenches that run for under ten seconds at -O0 was
measured on two cores of the shared machine at a load of 21 to 34, against
the CI run before it:

| Change | Measured on | CPU before | CPU after |
|---|---|---|---|
| Unit testbenches other than dma, fetch_arb, pi and sgl built at -O0 | build and run of those 20 | 1,071 s | 624 s |
| The same rule in mutant copies | m005, m011, m013, m017, m027, m035 | 347 s | 178 s |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
abc and yices, and rumur from Debian for make model. make synth, make pnr and
make gate need the OpenROAD flow and run outside .ci/run.

Coverage counts Verilator's line and branch points in rtl/ only. A line
point is a block of statements, which includes every case item and every arm
of an if and else-if chain. A branch point is one arm of a two-way if or of
a conditional operator. Exclusions are listed with their reasons in
dv/coverage_exclusions.txt, and an exclusion that matches no point fails the
run. The cover points of doc/test_plan.rst are SVA cover properties in
dv/tb/tb_ocn_cover.sv (the top's ports) and dv/tb/tb_ocn_cover_units.sv
(bound into units), read from the merged data by their labels, because
get_coverage() returns 0 in Verilator. A cover point that the suite does
not reach yet is listed with its reason in dv/coverage_misses.txt, which
make coverage reports without failing, as dv/known_issues.txt does for
tests.

The coverage build of the top level was measured on its own, with JOBS=2 on
the shared machine, by compiling Verilator's output with the flags of make
test. Verilation takes 25 s with or without coverage. The C++ takes 347 CPU
seconds with coverage against 245 s without, and 1.76 GB of memory at most
against 0.86 GB. Of the 57,951 coverage counters of the top level, 47,772
are copies of 323 source points inside per-function and per-entry generate
loops, which Verilator instruments in every copy. They are kept, because
leaving them out would leave those lines unmeasured, and they cost about
100 CPU seconds. Most of the time went elsewhere. make coverage built every
testbench a second time, and a unit testbench was compiled as one file, so
its run-once code, including the table of its coverage points, was compiled
at -O1. The fetch_arb testbench (14,254 counters from 817 source points)
took 16.5 CPU minutes that way and 105 CPU seconds in two groups. make test
now builds once with coverage, and make coverage only merges.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | one folder per unit, the library in rtl/lib, the package in rtl/pkg, file lists rtl/ocn.f, rtl/ocn_lean.f and rtl/ocn_small.f |
| dv/unit/ | unit testbenches |
| dv/tb/, dv/model/ | top-level testbench and the C reference model |
| dv/gate/ | reset check of the synthesized netlist from unknown state |
| dv/cases/ | hand-written cases for the reference model |
| dv/coverage_exclusions.txt | coverage exclusions with their reasons |
| dv/murphi/ | protocol models |
| dv/mutants/ | mutant table, enabled units and waivers |
| doc/ | specification and design documents (reStructuredText) |
| sw/include/ | register header |
| syn/ | flow config and SDC for synthesis and layout, the list of layouts, timing and sign-off report scripts, and the simulation models of the platform's RAM macros |
| scripts/ | the scripts behind the make targets |

## Known issues

Each line is a failing test, a feature not yet built, a target not yet met
or measured, or a weakness found by a test or by reading the RTL.

- make pnr fails. Layouts pass on fifteen units at reduced sizes
  (ocn_rst_db_track, ocn_rst_err, ocn_be_if, ocn_host_wr, ocn_buf_axi,
  ocn_sqe_fetch, ocn_fetch_arb, ocn_intr, ocn_regs, ocn_host_rd, ocn_qctx,
  ocn_cpl, ocn_prp, ocn_cmd_parse and ocn_tag_pool, see Place and route).
  ocn_dma (228,604 cells at these sizes) is not laid out, because it is past
  the memory of one layout on this machine and its parts have unregistered
  paths between them that the unit budgets give no time. ocn_fw_if stops in
  clock tree synthesis, because its tree is 361.5 ps deep at BC against the
  SDC's 187.6 ps estimate and hold repair of its input paths takes more
  buffers than detailed placement can place (two attempts, best 17,331
  buffers, no layout of this tree's RTL). The detailed routing of ocn_sgl
  was stopped by the kernel for memory beside other layouts and has not been
  run again. The layouts of eleven units ran with a hold margin of 10 ps and
  have not been run again with the present 25 ps. ocn_buf_axi meets setup at
  WC by +65.9 ps and ocn_sqe_fetch by +69.7 ps, and ocn_sqe_fetch meets hold
  at BC by +1.1 ps. The logic of ocn_top between its units (2,521 cells at
  full size) is in no layout, and the coverage check of make pnr counts
  units only.
- With the random draws of the testbench shifted by one (a test object
  that drew a seed when it was built), small/top_flr took 1,235 cycles for
  the light function's dispatch during the FLR, against its limit of 1,133
  cycles (host latency plus 600). The test keeps its own draws, so it
  passes, but the limit was missed on another stimulus of the same test,
  and the cause has not been looked into.
- lean/top_prp_slots fails the service bound of the data mover's bind
  property in tb_ocn_props_dma: the one function of the lean build waits 9
  cycles for a B2H pop against the bound of 8, while it repays the charge
  of its own short bursts. The formal form of the bound (dma_service3)
  leaves those cycles out and the simulation form counts them, so one of
  the two is wrong, and the cause has not been settled. The test is listed
  in dv/known_issues.txt.
- By reading ocn_prp, a chunk that hits a busy PRP slot of its tag still
  rewrites that slot's tag, chunk id and first and last entries needed. That
  would be unsafe if two chunks of one tag could be in the PRP engine at
  once, and whether the data mover allows that has not been checked.
- A rearm of a CC change in the cycle after the hub keeps that change takes
  the kept info from the registered RAM write in ocn_fw_if. An assertion
  checks the resent info, but no test brings the two into adjacent cycles,
  and a copy without the forward passes every test that was run on it (the
  fw_if unit test).
- Port hold is not summed across a unit boundary the way setup is, because
  the virtual clock's fixed latency cannot follow the clock tree from the
  slow to the fast corner (see Synthesis). Hold between units would be
  checked only by a layout of the units together.
- While firmware holds its event port, the tag pool takes no completion of
  either source, because a completion can raise an event and needs room in
  the event queue. The event hub takes that queue's events at once, so the
  wait lasts only while the queue is refilled, but no test measures it.
- The interrupt unit stamps each owing vector with a 14-bit epoch of its
  function's mask level. That the epoch cannot wrap between two visits of an
  owing vector rests on an estimate of the steps between them in
  doc/microarchitecture.rst, not on a proof, and the check that a level
  mask withdraws every owed write is proved only in the bounded
  intr_order_bmc.
- By reading ocn_intr and by a probe at its ports, a write withdrawn by
  i_func_mask or i_msix_en sets the PBA bit only when it leaves the send
  queue, which can be after the level has fallen, and a firing of the vector
  that meets the bit gives one MSI-X write for both. So a CQE posted after
  the level falls can owe no write of its own. doc/interface.rst (Ordering
  and collisions) allows this, because the unmask by the levels has not yet
  taken effect, and no top-level test checks the count in this case.
- The reference model raises an MSI-X write's error event at the write's own
  B handshake, while doc/interface.rst (Ordering and collisions) lets the
  block raise it up to 132 cycles after the B handshakes of every earlier
  MSI-X write. The model would therefore reject a rearm inside that window
  that the block answers by sending the event. No test rearms inside it.
- The 16-cycle window in which an invalid doorbell's event counts as raised
  (Ordering and collisions) was not worked out for a loaded block, where the
  event waits in a round robin over the functions' pending flags and then in
  the event hub. No test has reached its end.
- Once the block owes a source 256 dones (the tag count in the reduced
  build), it holds back that source's transfer and completion queue.
  top_done_hold_owed_limit checks this at the default and lean sizes only,
  because the reduced build's 64 tags cannot give 64 transfers waiting
  for dones alongside the test's other commands.
- The reference model judges a mask by a table write against an owed MSI-X
  write by a window of 16 cycles from the table write's handshake, inside
  which either outcome is accepted. Against a mask by i_func_mask or
  i_msix_en it accepts only the first two host AW handshakes after the
  level is sampled, and either value of the PBA bit for 2,064 cycles.
- The reference model does not merge an event raised after a rearm that
  firmware sent before taking the waiting event of that type, as
  doc/interface.rst (Events) states. The testbench firmware rearms only
  after taking the event, so no test reaches the case.
- A PRP list read whose beats fail only in part is placed by the RTL at
  the first entry of the read and by the reference model at the failing
  entry. The specification does not say which. The host model fails whole
  reads, so no test reaches the difference.
- On an intermediate tree of this work (commit e66cd4d, with the tag pool,
  register, fetch arbiter, PRP, SGL and reset changes but before the
  interrupt unit and port-path changes), top_fetch_service (function 2
  came back 20 times, below the test's own count), top_reset_list_hold (no
  list read of function 1 waited at the host port), top_drain_rules and
  small/top_drain_rules (the delete answered in the cycle in which
  EVT_RESET_DONE was offered, where the test wants a later cycle) and
  top_random_full_3 (its watchdog, after all traffic had ended) failed. All
  pass on this tree. The first two are checks of the tests' own stimulus.
  The top_drain_rules check of that tree was stricter than the
  specification, which orders the delete response after the reset's end
  and not after the cycle EVT_RESET_DONE is offered. The cause of the
  top_random_full_3 watchdog was not found.
- The fetch arbiter's service property is stated in SQEs and grants: while
  a function waits with credits, the others are granted at most the sum of
  their fetch weight plus 7 SQEs, and as many grants. It was a bound in
  cycles before the selector change. The refill now waits until no grant is
  in service, and a grant stays in service until the fetch engine reports
  it, so the wait in cycles follows from the count only once that report is
  bounded, which no proof shows. The bound is proved at three functions to
  20 cycles and at two functions to 30 cycles, with quanta and bursts of at
  most 2, and checked at full size in every top-level test. The unbounded
  form did not close (abc pdr about 1,300 s without a result).
- The fetch arbiter unit test's check that a function with no grant out
  shows idle within 20 cycles no longer counts cycles in which a queue
  broadcast is offered, because the list unit takes pops and broadcasts
  ahead of a grant done, and a run of broadcasts between pops held a done
  back 22 cycles. The specification bounds no such wait.
- The selector of ocn_fetch_arb is its largest part (131,381 of 229,782
  cells in make synth TOP=ocn_fetch_arb), for the per-function
  deficits, the age matrix of the least-recently-granted pick and the
  refill conditions over 64 functions. It was not reduced.
- The tag pool tells a tag allocated since reset from one that is not by an
  allocation mark that relies on allocation order, and its state RAM is not
  cleared by reset. An earlier form of the tag pool's bind module failed
  top_fetch_drr on a back-end completion naming tag 97 before any
  allocation of tag 97. By a trace of tag 98 in the same test, the cause is
  the check's place at the tag pool's input ports: the parser pushes an
  allocation and the command in the same cycle, the allocation waits in the
  parser's two-entry output while the tag pool holds it off for output
  room, and the back end can answer first. The tag pool's intake lets no
  message pass a waiting allocation, and the check now sits at the
  pipeline's entry in every top-level test. That it can fail was not shown:
  a planted fault was caught first by an intake assertion.
- Top-level tests that need more than the reduced sizes do not run on the
  reduced build: top_ns_isolation (nsidx 10), top_abort_busy and
  top_coalescing_sweep (9 I/O queues of one function), top_fetch_drr,
  top_fetch_classes and top_wrr_charge (more than 2 queues per function),
  top_tag_partition, top_isolation, top_func_views, top_tag_full_depth and
  top_fetch_service (functions above 3), and top_fairness,
  top_light_latency_reads, top_light_latency_writes,
  top_light_latency_read_data, top_wrr and top_throughput, whose targets
  are stated for the default sizes.
- By reading the RTL, NUM_NS must be a power of two, because the parser
  reads the namespace table at the low bits of NSID - 1 before its range
  check, and the list and fetch read slot counts must sit on boundaries of
  their own size, because the reorder RAM takes its bank address from the
  low bits of the host read ID. ocn_top checks both at elaboration.
- make gate has been run on this tree's RTL for the twelve units laid out
  before, ocn_sgl, ocn_cmd_parse, ocn_tag_pool and ocn_dma, but not for
  this tree's ocn_prp and ocn_fw_if. Its top-level check has run with at
  most twelve netlists at once, and the traffic tests on netlists are
  small/top_prp_page, small/top_sgl and small/top_prp_chain (the last on
  the older ocn_prp and ocn_fw_if). All 18 netlists would need about 15 GB
  in Verilator.
- The full-size make synth meets 533 MHz at the slow corner with +99.6 ps
  (reg2reg) and no failing endpoint, but before placement the flow builds
  no buffer tree, so the figures are without wire load and without
  buffering of nets into macro pins. The write mask of the CQ metadata RAM
  of ocn_qctx is driven by one gate with 23 mask pins (115 fF, 750 ps in
  the run of the tree before, where it ended the worst path) and must be
  split or registered before that unit is laid out at full size. The layout
  of ocn_qctx is of the reduced sizes, where that RAM holds far fewer
  queues.
- make synth TOP=ocn_cpl OCN_LIST=rtl/ocn_small.f, run for make gate's
  netlist, fails by -10.1 ps on one reg2out path, from the valid of its
  queue broadcast input skid (u_qb_in) through the pick of its context
  lookup to o_cq_ctx_rd_qidx. The RTL of ocn_cpl is that of the layout
  below, which met setup at both corners after repair. The path was not
  changed.
- The reduced build has not been synthesized whole since its data mover
  depths were sized to the slot counts. About 49,000 cells of the data
  mover would go at these sizes if its segment queues were kept as RAM
  macros, which they fell below the size of.
- The data mover's byte deficit round robin puts a transfer back at the
  tail of its function's list after each chunk, so a function's transfers
  finish together and its turns then go to the other function.
  top_dma_drr passes with shares of 0.3593 (reads) and 0.3434 (writes)
  against 1/3 plus or minus 0.03, so its read share is 0.004 inside the
  bound. It was 0.3415 on the tree before the owed-done count, and 0.3631
  with that count before the skids on the done ports. Putting a returning transfer at the head
  of its list gave 0.3285 to 0.3355 over seeds 1 to 3 but made
  top_random_full_3 fail on a transfer done status (0x4006 against 0x4004
  for tag 166), whose cause was not found, so it is not merged.
- .ci/run took 51.3 minutes with JOBS=4 on commit 608025c beside a layout,
  above the half hour aimed at, and 100.5 minutes pinned to two cores on
  commit f1ce2b2 beside another run, inside the 120-minute limit but not
  well inside it. A clean two-core measurement has not been made.
  A change that samples only the indexed entries in four property modules,
  instead of their whole arrays, cut top_cq_wrap from over 647 s to 411 s
  of processor time and top_random_full_1 from 183 s to 160 s on an
  earlier tree, but is not merged, because it was not yet shown that each
  changed check still fails on a planted fault.
- The buf_axi unit test follows another random run since its testbench is
  built without line coverage of its own lines. It still passes and hits
  the same RTL points.
- tag_pool_once, proved unbounded in make formal, needs 310 to 360 s of
  processor time and took 879 s of wall time on a core shared with a C++
  build, so on a loaded machine it can pass the 600 s limit of make formal
  and fail. The new tag pool bind checks that its induction needs were run
  in top_tag_full_depth and top_tag_partition before this tree, and in the
  whole of make test with this tree. The unbounded cpl_tail proof creates
  its watched CQ only once and assumes that a CQ invalidate never meets a
  completion request for that CQ in one cycle, which tb_ocn_props_cpl_tail
  checks in every top-level test. The unbounded forms of cmd_parse_once,
  cpl_once, fetch_arb_delete and dma_done are kept in dv/formal/open.
  cpl_once_bmc at 13 cycles does not reach a replayed completion since the
  CQ head rule, and depth 14 did not finish.
- The first invariant is composed in doc/formal_fetch.rst with one step
  that rests on no proof: that every allocation is eventually answered and
  released (liveness). The fetch engine step is proved only to 13 cycles
  (sqe_fetch_grant_bmc), which covers reads for grants and the delete
  marker but reaches no SQE leaving the engine, so the SQE's order and its
  CQ rest on tb_ocn_props_fetch_grant in simulation. A fault planted in the
  SQE's CQ passes the proof.
- The dma_done proof ties the host write port's function reset input to 0,
  so writes dropped for a function in reset are checked only by the
  tb_ocn_props_dma_done bind module and the host_wr unit test.
- Seed 25 of top_random_full failed on the tree before this one: the
  reference model still counted vector 18's aggregation timer as running
  at the end of the run, long after its latest expiry at cycle 23,571, so
  the test never saw the model idle. The model leaves a timer running past
  its latest expiry when writes were held off at the host port in its
  interval, and whether the vector fired or was lost was not found. Seed 25
  passes on this tree, whose interrupt unit and model differ, so that
  shows nothing about the cause.
- On the tree with the new PRP list draw and the RTL before the host write
  port's drop,
  seed 10 reached the watchdog after its traffic ended. The four commands
  the message names are asynchronous event requests, which the firmware
  model holds by design until the end of the test, and the model lists only
  four pending items, so the one that was stuck is hidden. Its cause was
  not found. Seed 10 passes with this tree's RTL and model, but its traffic
  differs from about cycle 29,450, so that shows nothing about the cause.
- Seed 26 of top_random_full failed, on the tree before the list unit
  moved to RAM, the fetch arbiter's bind check that a
  function has no slot room past its fetch limit. Function 56, at a fetch
  limit of 1, got a grant of one SQE that was already fetched. The fetch
  engine read nothing and returned the slot in the cycle of the grant
  done, so slot room rose before the check, which follows the
  fetch_arb_service proof's assumption that a grant holds its slot until
  its grant done has passed the list unit, counted the grant as ended. The
  specification's rule, no more SQE reads of a function outstanding than
  its limit, is met. The assumption is too narrow for a grant that reads
  nothing: the proof must count slot returns as the credit unit does, and
  the bind check must then follow it. Neither was changed in this tree,
  where seed 26 passes on different timing.
- The interface specification gives no cycle bound from a firing other
  than a timer's (a CQE write response, a threshold or an unmask by a
  table write) to its MSI-X write. With a bound of 64 cycles, the reference
  model saw 68 to 164 cycles with no write held off at the host port in
  top_coalescing_sweep, top_reset_admin_held and seeds 1, 9 and 17 of
  top_random_full, and the cause in the interrupt unit was not found.
- The aggregation-time bound holds only while MSI-X writes are not held off
  at the host port, as the interface specification (Interrupts) defines it,
  so under heavy write traffic few timers are checked.
- The reference model takes an invalid doorbell's event as raised within 8
  cycles of the handshake it sees for the doorbell write, the later of AW
  and W. The interface specification (Ordering and collisions, event
  rearm) lets it count as raised at any cycle from the W handshake to 16
  cycles after the B response, so for a rearm request accepted later in
  that span, where the outcome is free, the model takes the event as
  dropped and would fail a block that sends it. The testbench firmware
  rearms only after taking the event, so no test reaches the difference.
- The reference model allows at most 2 data or CQE writes of a function to
  have their AW handshake more than 8 cycles after its reset or FLR
  handshake, the latest start the specification allows for a function
  alone. When other functions clear CC.EN in the same cycles, the
  specification allows a controller reset to start 8 cycles later for each
  of them, which the model does not add, so there it is stricter than the
  specification. With the host write port as it is, no test reaches 2 such
  writes, so that limit is shown only by the model's own cases.
- The BAR0 driver's stress mode is used by top_bar_stress and top_random_1
  to 3. top_random_full stays in the default mode (stress mode is its
  +BAR_STRESS option). In stress mode seed 6 failed on an earlier tree, on
  the fetch arbiter's check that a pick finds its SQ at the list head after
  an FLR and a controller reset of function 21. That check has since been
  replaced by the checks of grant dones and refunds, and seed 6 passes in
  stress mode on the tree before the list unit was moved to RAM. Stress
  mode has not been run on seeds beyond 6.
- When a write error response and another error of the same transfer lie
  in one write burst or the 128 bytes after it, the interface specification
  (Transfer errors) leaves free which status is recorded, because the data
  mover marks errors per 32-byte beat. The model reports such a pair as a
  limit, so top_double_errors places its errors apart, and top_random_full
  injects no host error on SGL descriptors or PI data.
- The boundary of the last two cycles of a controller reset at the ports is
  derived from the RTL's pipeline depths. top_reset_edges offers CTL_FLR
  around the end of the reset and checks that each FLR either takes the
  reset over or runs after it, in that order as the offer moves later, but
  its BAR driver cannot read CSTS every cycle, so it does not place the FLR
  in exactly those cycles. The rst_err unit test does.
- The second phase of top_sgl_fairness, which catches deliberate test bug
  t001 (the per-burst minimum charge removed), does so by a narrow margin:
  the fault misses the bound by 6%, and the clean tree passes on seeds 1 to
  3 by 8% to 23%.
- Verilator 5.052, in the build with line coverage, compiled the
  field-by-field assembly of ocn_intr's 103-bit CQE operation into one
  shift that lost its upper word. The places where a packed struct wider
  than 64 bits is filled field by field in combinational logic were listed
  from Verilator's JSON output of the default build. Every such place
  outside ocn_fetch_arb was checked: its unit test, built with coverage,
  passes, and fails on a copy that clears the bits of that struct above bit
  63. Three were fixed in the tests or the RTL: ocn_intr_send builds its
  MSI-X write address in one assignment, the regs test checks functions 8
  to 11, and the completion unit test places its CQs above 2^48 and checks
  each CQE address in full. The one place in ocn_fetch_arb, the arbitration
  settings word of ocn_fetch_arb_cfg, is now written in one assignment.
- top_wrr (about 140 s of CPU time) runs longer than the two minutes aimed
  at for a top-level test. Its 20,000 SQEs take about 500,000 cycles,
  because the host write port lets at most 24 CQE writes be outstanding,
  and more CQs do not lift that limit.
- Mutants m012 and m043 survive and are waived as equivalent, with their
  reasons in dv/mutants/waivers.txt. Mutants m037 and m049 survive their
  unit tests and are proved equivalent by eqy (dv/mutants/m037.eqy and
  m049.eqy), which the mutant run repeats. m049's proof splits ocn_sqe_fetch
  into about 4,800 partitions and took 10.5 minutes of CPU time.
- make gate's reset check treats an output as the payload of a valid when
  its name, after the i_ or o_ prefix, begins with the name of a valid
  port, so a control output whose name happens to begin that way is not
  checked for a known value.
