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
| Normal and abrupt shutdown with CSTS.SHST under traffic | top_shutdown |
| Coalescing count cleared by an FLR | top_flr_coalescing |
| FLR taking over a controller reset, one flush marker per queue | top_flr_in_crst |
| SQ deletion with commands outstanding, right behind a fetch read, and the SQ made again | top_sq_delete |
| SQ tail doorbells from 16 cycles before to 16 after the SQ delete request, one CQE for every SQE read and none read behind the delete | top_sq_delete_race |
| CQ deletion refused while SQs are bound | top_cq_delete |
| Abort of commands in the SQ, queued and at the back end, with the I/O tags exhausted, with four AERs held, and with the table full | top_abort, top_abort_tags_exhausted, top_abort_aer, top_abort_busy |
| List read, data write and data read errors | top_xfer_errors |
| Two errors of different kinds in one transfer, the first in host data order deciding the status | top_double_errors |
| Host read error on SGL descriptors read ahead, inside and outside the list reads the walk issues | top_sgl_ahead_error |
| MSI-X write error raised as an event | top_msix_error |
| Admin data of 12 KB and 8 KB in 4 KB firmware transfers | top_admin_xfer_len |
| Coalescing threshold, timer bound, disabled, time 0, shared vector and admin CQ | top_coalescing |
| Coalescing timers of eight vectors while another takes a CQE stream | top_coalescing_sweep |
| Coalesced firings under entry mask, function mask and MSI-X disable, with PBA | top_coalescing_mask |
| Invalid doorbells raised as events, and an AER completed with one | top_db_events |
| Unloaded doorbell-to-dispatch latency | top_latency |
| SGL data blocks of odd address and length, segments ending in a last segment, bit buckets on reads, every SGL error status, commands moved in several transfers | top_sgl |
| SGL segment linked to itself failing with its status, and an FLR of that function with walks in flight while a second function runs | top_sgl_loop |
| One-byte SGL data blocks against 64 KB PRP reads at equal weight, and the CQE and MSI-X writes of a third, light function | top_sgl_fairness |
| PI types 1 to 3, 512 and 4096-byte blocks, PRACT 0 and 1 in both directions, each PRCHK bit, blocks spanning pages and split between SGL chunks, injected guard, application tag and reference tag errors | top_pi_formats |
| SGL commands and PI formats taken or refused as SGL_EN and PI_EN give, in the default and the lean build | top_sgl_pi_switches, lean/top_sgl_pi_switches |
| Lean build: enable, PRP read and write | lean/top_enable, lean/top_prp_page |
| Reduced build: the tests above that fit its 4 functions, 8 queues, 16 vectors and 8 namespaces, among them enable, admin and I/O queues, PRP page, list and chain, CQ wrap and shared CQ, MSI-X, coalescing, controller reset, FLR, abort, SGL, PI and random traffic on three seeds (44 pass, 3 listed as known issues) | small/TEST in dv/tb/tests.list |

With two or more functions:

| Feature | Test |
|---|---|
| Per-function register views, queue and vector ranges, doorbells and MSI-X entries beyond a range, one function disabled and enabled while others run | top_func_views |
| Namespace attachment, NSID and LBA range checks, and MDTS, with failing commands kept from the back end | top_ns_isolation |
| Deficit round robin across functions by fetch weight | top_fetch_drr |
| Urgent served first, weighted round robin by class, round robin within a function | top_fetch_classes |
| Arbitration Burst | top_arb_burst |
| Weighted round robin classes charged by SQEs fetched | top_wrr_charge |
| Tag partition with shared overflow and cap, a stalled function starving only itself, admin-only tags | top_tag_partition |
| SQE fetch reads held at the host port by ARREADY when a controller reset or FLR starts, at most 2 issued after it | top_reset_fetch_hold |
| FLR offered around the end of a controller reset, and a BAR write in the first cycle after an FLR response followed by a controller reset | top_reset_edges |
| All 4,096 tags held over 64 functions, the next I/O and admin command refused by their credits, then every command released at once | top_tag_full_depth |
| Data mover deficit round robin in bytes by DMA weight, both directions | top_dma_drr |
| A flooding function and one never draining its CQ beside a light function | top_isolation |
| Constrained-random traffic on fixed seeds: many functions and queues, queue sizes from 2 entries, lengths up to MDTS, PRP lists, random host latency, back-end completions out of order with transfers cut at random byte offsets, error statuses and back-pressure | top_random_1, top_random_2, top_random_3 |
| Constrained-random traffic over every feature on fixed seeds: CC.MPS 0 to 4 per function with PRP lists chained at each page size, SGLs of every descriptor type, PI types 1 to 3 and metadata without PI at 512 and 4096 bytes with PRACT 0 and 1 and random PRCHK in both directions, SQ and CQ deletes with commands outstanding, aborts, controller resets and FLRs of random functions while the others run, and coalescing thresholds and timers on random vectors | top_random_full_1, top_random_full_2, top_random_full_3 |

make test-seeds ran top_random_full on seeds 1 to 50 (JOBS=3) on the tree
before the abort fix: 44 seeds passed and 6 failed. Seeds 3, 13, 33, 36 and
39 failed on an abort that met its function's controller reset, which the
fix closed, and seed 50 on an I/O command dispatched in the cycle its
function's CTL_FLR was accepted (see Known issues). The six seeds were run
again with scripts/run_test.sh on the integrated tree. Seeds 3, 13, 36 and
39 pass, seed 50 fails as before, and seed 33 fails on an assumption of the
arbiter's service proof, an SQ deleted between pick and grant, which its
bind module checks (see Known issues). The other 44 seeds have not been run
on the integrated tree. The 44 seeds that passed in the first run completed
17,503 I/O commands, among them 10,112 PRP commands
spread over the five page sizes, 4,812 SGL commands and 4,899 commands on PI
or metadata namespaces, and ran 132 controller resets, 132 FLRs, 216 SQ
deletes, 83 CQ deletes and 506 aborts (369 answered CR_ABORTED). A seed
takes 36 s of CPU time at the median and 49 s at most.

Tests that fail are listed in dv/known_issues.txt and under Known issues
below. Every unit also has its own testbench in dv/unit. Among them, qctx
holds an SQ delete marker until the tail doorbells in flight at its turn
have been notified, host_rd and sqe_fetch drop the SQE fetch reads of a
function in reset and make up their SQEs, pi and dma record the first of two
errors of one transfer in data order, rst_err takes an FLR in each of the
last two cycles of a controller reset, and regs absorbs into an FLR a
controller reset request raised during it.

make formal runs SymbiYosys on single units at four I/O queues and eight
tags (doc/formal.rst and doc/formal_fetch.rst). Two properties are proved
unbounded: the interrupt unit writes no more MSI-X messages for a vector
than it has taken CQE events for it, and the fetch engine passes no SQE of
an SQ behind its delete marker. The others hold as bounded proofs from
reset: the completion engine writes CQEs in slot order and never into a
full CQ, and tells the interrupt unit only after a CQE's write response (13
cycles), the tag pool holds a completion while its transfer is with the
data mover (15 cycles) and gives one completion per allocated tag (12
cycles), and a backlogged function is served by the fetch arbiter and by
the data mover's byte deficit round robin within a stated bound at two
functions (30 cycles). Their unbounded versions do not close yet (see Known
issues). Every property and assumption is also bound into the top-level
testbench as a concurrent assertion, so an assumption that the rest of the
design breaks fails a test.

## Measured results

Every figure is measured at the ports, as the specification's measured
targets define it, with the host latency drawn per request within 533 cycles
plus or minus 25% (write responses likewise), no back-pressure from the host
model and a back end that answers at once. All runs use seed 1, and every CQE,
data byte and interrupt of them is checked against the reference model.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded doorbell-to-dispatch latency, host latency 533 cycles | at most 581 cycles | 568 cycles | make test (top_latency) |
| Host data bytes of a PRP function against a one-byte-SGL function at equal weight, 30,000 cycles | the share in doc/interface.rst (Transfers) | 451,584 against 1,648 bytes (99.6%) | make test (top_sgl_fairness) |
| Host data bytes of a PRP function at four times the quantum of a 128-byte-SGL function, 30,000 cycles | at least 615,936 by the charge in doc/interface.rst (Transfers) | 717,952 against 104,064 bytes | make test (top_sgl_fairness) |
| 4 KB random reads, one function, 64 SQs at depth 32: host W channel busy | at least 90% | 100.0% | make test (top_throughput) |
| the same: cycles per completed command | at most 142 | 129.9 | make test (top_throughput) |
| Light function doorbell to dispatch, 99.9th percentile, another function saturating reads | at most 1,133 cycles | 696 cycles | make test (top_light_latency_reads) |
| the same, another function saturating writes | at most 1,133 cycles | 841 cycles | make test (top_light_latency_writes) |
| Host data bytes per function, eight functions at equal DMA weight, four with 4 KB and four with 128 KB reads, 200,000 cycles | 12.5% plus or minus 1.5% each | 12.3% to 12.7% | make test (top_fairness) |
| Weighted round robin classes over 20,000 SQEs, weights 4, 2 and 1, share over weight share | 0.98 to 1.02 | high 1.001, medium 0.999, low 1.000 | make test (top_wrr) |
| Line and branch coverage of rtl/, over every test that passed | at least 90% of each | 97.7% of lines (1,210 of 1,238), 98.3% of branches (1,904 of 1,936) | make coverage |
| Cover points of doc/test_plan.rst hit, same run | all 114 | 108, the other 6 listed in dv/coverage_misses.txt | make coverage |

The throughput window is 40,000 cycles after 10,000 of warm-up. The
light-function figures come from 300 samples each, so their 99.9th
percentile by nearest rank is the largest sample. Fairness counts host W
data bytes only. The weighted round robin run keeps every SQ backlogged with
a tag cap of 128 and SQ sizes of 100, 124 and 128 entries, whose wraps cut
reads short of 8 SQEs.

top_throughput ends with a controller reset after its window, so the
commands still in flight end with the drain, and every CQE and byte written
before it is still compared with the model. top_wrr takes more than the two
minutes of CPU time aimed at for a top-level test (see Known issues). The
specified windows are kept. The coverage figures are from the .ci/run of
this tree described under Build and test.

## Synthesis

make synth runs the synthesis step of the stock OpenROAD flow for ASAP7 on
the full-size default build (syn/config.mk, Yosys with the slang front end),
then OpenSTA at the slow corner with syn/constraint.sdc: one 533 MHz clock,
input and output delays of 30% of the period on every port as maximum, and
10% for inputs and 0 for outputs as minimum. It prints the cell count, the
area, the macro count, the worst
setup slack of each path group (reg2reg, in2reg, reg2out, in2out) and the
failing endpoints by unit and source unit. It also prints one line per unit
with its cells, area and macros, where a unit is an instance in the top
module of the elaborated design and the cells of the top module itself get a
line of their own. It fails when a figure or a unit's line is missing. The
flow runs in `$(BUILD)/synth`, and the path details are written to
`$(BUILD)/synth/timing.rpt`.

The reset input is left untimed, because its buffer tree is only built at
placement. Place and route is not part of make synth. `make synth
TOP=<module>` runs the same flow, config and SDC on one unit, whose ports
then get the same 30% budgets. The design is mapped hierarchically, each
unit above the flow's keep size on its own and with the flow's area script,
because flat mapping with the speed script did not finish in several hours.
The slack is printed as synthesized and again after the flow's electrical
repair (repair_design). Without placement that repair only resizes gates
and builds no buffer tree, so a net of hundreds of loads must be split in
the RTL.

### Full-size runs

The latest completed full-size make synth was run on commit 5b72e5e,
before the arbiter fix described below and before the ordering changes of
the delete and reset paths, and took about an hour on a shared machine.
That tree printed totals only, so the unit lines were taken by running the
current syn/sta.tcl on the same netlist. A second full-size run, on the
integrated tree with the arbiter fix and the ordering changes, was started
and had not finished when this tree was committed (see Known issues).

| make synth, full-size default build, commit 5b72e5e | Figure |
|---|---|
| cells | 1,413,687 |
| area | 423,621.6 um2 |
| macros | 879 |
| worst setup slack, reg2reg, as synthesized and resized | -146.7 ps, -146.7 ps |
| worst setup slack, in2reg, as synthesized and resized | +562.0 ps, +663.3 ps |
| worst setup slack, reg2out, as synthesized and resized | +837.9 ps, +837.9 ps |
| in2out | no paths |
| failing endpoints after resizing | 586, all in ocn_fetch_arb from ocn_fetch_arb |

| Unit | Instance | Cells | Area (um2) | Macros |
|---|---|---|---|---|
| ocn_dma | u_dma | 419,084 | 120,733.1 | 240 |
| ocn_fetch_arb | u_fetch_arb | 275,182 | 37,083.6 | 8 |
| ocn_tag_pool | u_tag_pool | 88,131 | 97,254.1 | 315 |
| ocn_qctx | u_qctx | 72,558 | 27,716.3 | 68 |
| ocn_prp | u_prp | 68,880 | 10,606.7 | 7 |
| ocn_intr | u_intr | 59,042 | 13,937.4 | 24 |
| ocn_host_rd | u_host_rd | 57,752 | 25,020.4 | 64 |
| ocn_regs | u_regs | 56,780 | 7,869.3 | 2 |
| ocn_cpl | u_cpl | 53,237 | 30,644.6 | 87 |
| ocn_fw_if | u_fw_if | 51,962 | 9,616.9 | 9 |
| ocn_cmd_parse | u_cmd_parse | 47,628 | 9,376.2 | 9 |
| ocn_sgl | g_sgl.u_sgl | 40,076 | 11,418.5 | 23 |
| ocn_rst_err | u_rst_err | 39,938 | 4,748.6 | 0 |
| ocn_sqe_fetch | u_sqe_fetch | 29,399 | 6,183.0 | 8 |
| ocn_host_wr | u_host_wr | 23,262 | 3,104.2 | 0 |
| ocn_buf_axi | u_buf_axi | 13,858 | 3,389.4 | 5 |
| ocn_be_if | u_be_if | 7,670 | 3,869.8 | 10 |
| ocn_rst_db_track | u_db_track | 5,599 | 732.2 | 0 |
| ocn_top's own cells | | 3,649 | 317.5 | 0 |

Every failing endpoint lay on one path of the arbiter: from the list unit's
SQ metadata RAM, through the credit return that its write stage decides,
into the per-function I/O and fetch slot counts of ocn_fetch_arb_credit
(549 endpoints in io_used_r, 35 in slots_r and 2 in the back-end queue
count). The credit return is now registered in the credit unit, so a return
is counted one cycle later, which can only delay a grant. The list unit's
next and previous link RAM writes are registered too, because their address
is a list end chosen late in the write stage and drives the row and lane
mask pins of every macro bank. Their data is forwarded to the write stage
from both the pending and the last write. With both changes every
measured target is still met, with the figures given under Measured results.

### Unit runs

Every unit synthesized alone meets 533 MHz at the slow corner (worst slack
of any group, resized). Each figure was taken when that unit's fixes were
made. Those taken before the switch to hierarchical mapping with the area
script used flat mapping and the speed script. The full-size run above
contains every unit at a later state and failed only in ocn_fetch_arb.

| Unit | Worst slack | Unit | Worst slack |
|---|---|---|---|
| ocn_tag_pool | +132.3 ps | ocn_dma_sched | +344.0 ps |
| ocn_qctx | +104.8 ps | ocn_dma_h2b | +287.5 ps |
| ocn_cpl | +56.6 ps | ocn_dma_b2h | +365.2 ps |
| ocn_intr | +404.0 ps | ocn_pi | +688.6 ps |
| ocn_sqe_fetch | +479.4 ps | ocn_prp | +740.4 ps |
| ocn_cmd_parse | +100.3 ps | ocn_sgl | +551.3 ps |
| ocn_be_if | +847.8 ps | ocn_host_rd | +400.0 ps |
| ocn_fw_if | +755.9 ps | ocn_host_wr | +569.1 ps |
| ocn_regs | +615.8 ps | ocn_buf_axi | +737.2 ps |
| ocn_rst_err | +376.4 ps | ocn_fetch_arb | +156.1 ps |
| ocn_dma | +217.7 ps | | |

The two latest unit runs were made after the arbiter fix:

| make synth TOP=ocn_fetch_arb | Figure | make synth TOP=ocn_dma | Figure |
|---|---|---|---|
| cells | 275,037 | cells | 419,775 |
| area | 36,908.4 um2 | area | 120,843.4 um2 |
| macros | 8 | macros | 240 |
| reg2reg | +218.0 ps | reg2reg | +217.7 ps |
| in2reg | +156.1 ps | in2reg | +534.2 ps |
| reg2out | +1,006.3 ps | reg2out | +950.3 ps |
| failing endpoints | 0 | failing endpoints | 0 |

The slack of both runs is the same as synthesized and resized. The ocn_dma
figure covers its top (dispatch and ocn_dma_done) together with its
submodules. Before these runs ocn_fetch_arb failed by 185.4 ps (in2reg) and
108.3 ps (reg2reg) into the same counts, and ocn_dma had no figure because
flat mapping did not finish.

With OCN_RAM_MACROS defined, as syn/config.mk does, the RAM wrappers build
every array over 4,096 bits from the platform's macros and keep smaller
arrays as flops. ocn_ram_1r1w uses the register files (128x64, 64x64 and
32x46) and ocn_ram_1rw the single-port SRAMs (256x32, 256x256, 2048x39 and
128x64). The macro that needs the fewest instances is chosen, the array is
banked by depth and sliced by width, and in the register files words
narrower than half a row are packed into one row and written through the bit
mask. Every bank gets its own copy of the row address and the write mask,
gated by its select, and every group of 8 banks its own copy of the write
data, because nets into macro pins are not buffered before placement.
Simulation models of these macros are in syn/models. The lib_ram_macro unit
test runs the mapped wrappers at ten shapes against a plain array and checks
the macro, bank, slice and packing chosen for each.

## Place and route

make pnr runs the stock OpenROAD flow for ASAP7 from synthesis to its final
report, with the config and SDC of make synth (syn/config.mk and
syn/constraint.sdc), on the reduced build unless OCN_LIST names another. The
SDC gives one 533 MHz clock and, on every port, a maximum input and output
delay of 30% of the period and a minimum of 10% for inputs and 0 for
outputs. The minimum input delay stands for a launching flop on the same
clock tree. With 0 instead, the first layout of ocn_host_wr stopped in clock
tree synthesis after 2,580 hold buffers with -177.4 ps of hold slack left at
its input flops, about the tree's insertion delay. The reset is timed here,
because placement builds its buffer tree, while make synth sets
OCN_RESET_UNTIMED and leaves it out. Timing is checked at the WC and BC
corners, and the RAM wrappers map their larger arrays to the platform's
macros (OCN_RAM_MACROS). At the end of the final report syn/pnr_report.tcl
writes the signal nets without a wire and the worst setup and hold slack of
each corner. scripts/pnr.sh then prints these figures and the router's DRC
count from the detailed-route log and 5_route_drc.rpt, and fails when a
report or one of its lines is missing, when a net is unrouted, on any DRC
violation, or on negative slack.

The whole reduced build does not fit a layout on this machine. `make synth
OCN_LIST=rtl/ocn_small.f` gives it 771,718 cells (130,494 um2, 91
register-file macros), where about 60,000 cells already take 18 GB of the
24 GB, because the 256-bit data path and the fixed-depth FIFOs and reorder
buffers do not shrink with the sizes. That synthesis meets 533 MHz at the
slow corner before placement, with a worst setup slack of +87.1 ps
(reg2reg, as synthesized and resized) and no failing endpoint, with the
reset untimed as in make synth. The layout is therefore run unit by unit at
the reduced sizes (`make pnr TOP=<module>`), from the same config and SDC.

| make pnr TOP=ocn_host_wr, reduced sizes | Figure |
|---|---|
| cells after synthesis | 11,062 |
| signal nets, unrouted | 13,135, 0 |
| router DRC violations | 0 |
| worst setup and hold slack, WC | +298.7 ps, +47.7 ps |
| worst setup and hold slack, BC | +509.5 ps, +40.1 ps |
| result | pass |

The first attempt on ocn_host_wr, with a minimum input delay of 0, stopped
in clock tree synthesis as described above. The second, with the SDC of
this tree, passed clock tree synthesis with 43 hold buffers and was stopped
in detailed routing, and detailed routing was then resumed from its global
route and finished in 22 minutes with the figures above. Only ocn_host_wr
has been laid out. ocn_intr was started and stopped in global placement to
keep to one layout at a time, and the other units have not been run.

make gate has not completed. The Icarus run from unknown state did not
finish compiling the 771,718-cell netlist of the reduced build (it held
about 5 GB for 50 minutes on an earlier netlist of the same build with 4
namespaces, and was run again on the current netlist), and the Verilator
top-level test of that netlist was not reached, so neither check has a
result.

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
| make synth | synthesis of the full-size default build for ASAP7 in the stock OpenROAD flow, then OpenSTA at 533 MHz at the slow corner (outside CI; needs the flow in FLOW_HOME) |
| make pnr | the stock OpenROAD flow for ASAP7 from synthesis to the final report on the reduced build, or on one unit at reduced sizes with TOP=<module>, then its routing, router DRC and slack figures at both corners (outside CI) |
| make gate | the synthesized netlist of the reduced build (make synth OCN_LIST=rtl/ocn_small.f) through reset from unknown state (Icarus) and in one top-level test against the reference model (Verilator), outside CI |

make test runs its builds and tests in one queue of JOBS slots (JOBS is the
number of cores unless set). The top-level build goes first, then the unit
tests with the largest sources first, then the lean and reduced builds and
the top-level tests, which wait for their build. A test named lean/TEST or
small/TEST runs TEST on the lean or the reduced build. dv/tb/tests.list is
kept in order of run time, longest first. The Verilator run-time library is
compiled once per build folder and linked into every testbench. Generated
C++ is compiled at -O1 and code that Verilator marks as run once at -O0, in
8 groups for the top level and in 2 for a unit testbench. Tracing is off
and random initial state stays on. Every build counts Verilator's line,
branch and user coverage points (toggle coverage is off), so each test
leaves build/test/NAME/coverage.dat, and make coverage, run after make
test, only merges and checks these files. The mutant runs
build without coverage (COVERAGE=0). make lint and make elab check their
three file lists side by side.

A top-level test with a second column in dv/tb/tests.list fails as a watchdog
once its run passes that simulated time, which is three times that of its
passing run at seed 1. A mutant run fails the same way at twice the
simulated time of its test's passing run on the clean tree, which is taken
from make test unless a source file is newer. TEST_TIMEOUT (1,800 s of wall
time) stays as a backstop. It was 600 s until top_cq_wrap reached it in a
two-core run.

.ci/run prints the wall and CPU time of each target. The figures below are
from one .ci/run of this tree on a fresh clone with an empty HOME, on the
eight-core machine with JOBS left at the core count, while a full-size
synthesis ran beside it on one core.

| Target | Wall time | CPU time (user and system) |
|---|---|---|
| make lint | 19 s | 34 s |
| make test | 901 s | 5,161 s |
| make elab | 47 s | 101 s |
| make coverage | 11 s | 10 s |
| make formal | 44 s | 117 s |
| make mutants-ci | 349 s | 2,486 s |
| whole .ci/run, closing with 199 passed, 0 failed | 22.9 min | 131.9 min |

The two-core time of .ci/run has not been measured (see Known issues). The
131.9 CPU minutes of the run above would take at least 66 minutes on two
cores, inside the 120-minute limit but far above the half hour aimed at.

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
| dv/gate/ | reset check of the synthesized netlist from unknown state, and the flop model of the gate-level runs |
| dv/cases/ | hand-written cases for the reference model |
| dv/coverage_exclusions.txt | coverage exclusions with their reasons |
| dv/murphi/ | protocol models |
| dv/mutants/ | mutant table, enabled units and waivers |
| doc/ | specification and design documents (reStructuredText) |
| sw/include/ | register header |
| syn/ | flow config and SDC for synthesis and layout, timing and sign-off report scripts, and the simulation models of the platform's RAM macros |
| scripts/ | the scripts behind the make targets |

## Known issues

Each line is a failing test, a feature not yet built, a target not yet met
or measured, or a weakness found by a test or by reading the RTL.

- small/top_dma_drr fails on the reduced build. Function 1 gets a
  buffer-to-host share of 0.3005 at half the DMA weight of function 2,
  outside 1/3 within 0.03. The build has 16 host write slots against 64 in
  the default build, where the test passes. The cause is not found.
- small/top_arb_burst fails on the reduced build. The Arbitration Burst of 4
  is fetched whole in only 6 of 615 turns while both SQs are backlogged. The
  8 fetch slots and 40 I/O tags of the build may cut the grants short, which
  is not confirmed.
- top_sq_delete_race, top_fetch_error and small/top_fetch_error fail on
  assumptions of the fetch arbiter's service proof that the design breaks,
  which their bind module checks in every top-level test. An SQ deleted
  between pick and grant returns the pick's fetch slot, where the proof
  assumes a pick always finds its SQ at the list head, and a function whose
  SQE fetch read fails stops fetching with a grant out, where the proof
  assumes it shows reading until its grant is done. The proof therefore
  does not cover either case. Both tests passed before the bind module was
  added, and their own checks still pass up to the assertion.
- Top-level tests that need more than the reduced sizes do not run on the
  reduced build: top_ns_isolation (nsidx 10), top_abort_busy and
  top_coalescing_sweep (9 I/O queues of one function), top_fetch_drr,
  top_fetch_classes and top_wrr_charge (more than 2 queues per function),
  top_tag_partition, top_isolation, top_func_views and top_tag_full_depth
  (functions above 3), and top_fairness, top_light_latency_reads,
  top_light_latency_writes, top_wrr and top_throughput, whose targets are
  stated for the default sizes.
- By reading the RTL, NUM_NS must be a power of two, because the parser
  reads the namespace table at the low bits of NSID - 1 before its range
  check, and the list and fetch read slot counts must sit on boundaries of
  their own size, because the reorder RAM takes its bank address from the
  low bits of the host read ID. ocn_top checks both at elaboration.
- Place and route has not passed. The whole reduced build synthesizes to
  771,718 cells, far above what this machine can lay out, so make pnr was
  run unit by unit, and only on ocn_host_wr (see Place and route). The
  other units at reduced sizes have not been laid out.
- make gate has no result. Icarus did not finish compiling the 771,718-cell
  netlist of the reduced build, and the Verilator top-level test on that
  netlist was not reached.
- Timing of the full-size design after the arbiter fix and the ordering
  changes rests on unit runs. The latest completed full-size make synth
  (commit 5b72e5e) failed only in ocn_fetch_arb, by 146.7 ps, and that path
  was fixed and checked with make synth TOP=ocn_fetch_arb. A second
  full-size run on the integrated tree had not finished when this tree was
  committed. The ordering changes (the delete marker's doorbell wait with
  the current deleting bit looked up by the doorbell check, the host port's
  drop of fetch reads in reset and the error lane of the data mover's
  pipes) have no synthesis figure of their own. Before placement the flow
  builds no buffer tree, so the figures are without wire load and without
  buffering of nets into macro pins.
- ocn_fetch_arb takes 275,182 cells, a fifth of the design, for its ready
  lists and credit checks. Its list unit keeps the ready state of the 1,088
  SQs (4,352 bits) and the heads and tails of the 320 lists (7,040 bits) in
  flops behind 1,088-way and 320-way selects, because the state must be
  reset and a list end is chosen in the write stage from the metadata RAM's
  output, so a list-end RAM needs one more pipeline stage. Its selector and
  credit unit work out a candidate and counts for all 64 functions every
  cycle. The RAM wrappers keep arrays of up to 4,096 bits in flops, which
  costs ocn_dma 8,667 to 17,790 cells for each of twelve such arrays. None
  of this has been reduced.
- Six cover points of the test plan are not reached and are listed with
  their reasons in dv/coverage_misses.txt: the five BAR0 back-pressure
  points, because the testbench's BAR0 driver makes one access at a time
  and never holds BREADY or RREADY low, and cov_aqa_kept_after_reset, whose
  cause is not found.
- The two-core CI time has not been measured. One attempt, pinned to two
  cores while other jobs kept the machine's load at about 25, had finished
  only make lint and 16 unit tests after 45 minutes and was stopped. From
  its 131.9 CPU minutes, .ci/run needs at least 66 minutes on two cores,
  against the half hour aimed at, and its 22.9 minutes on eight cores are
  also above it.
- Five unbounded proofs do not close and are kept out of make formal
  (dv/formal/open, run by make formal-open): cpl_tail and tag_order ran to
  about ten minutes, tag_pool_once to 900 s and fetch_arb_service and
  dma_service to 1,200 s without a result, and k-induction at depth 30
  found induction counterexamples for the last three. make formal runs
  their bounded versions, of 13, 15, 12, 30 and 30 cycles from reset. The
  bounded completion proof does not reach a CQ tail wrap, a park list
  replay or a park list flush.
- The first invariant (one CQE per fetched SQE) is proved in parts only
  (doc/formal_fetch.rst). The parser's one tag per SQE, the completion
  engine's one CQE or discard per completion request and the arbiter's stop
  of grants at an SQ delete are assumed by the composition and not proved.
  No proof covers the data mover, so that a transfer ends only after the
  write responses of all its data rests on simulation.
- Bounded service is proved at two functions only, for the arbiter with
  quanta and bursts of at most 2 and for the data mover with 1-byte
  transfers and no resets, charges, errors, PI or SGL cuts. By reading the
  RTL, a function that goes idle gets its full quantum back at once, and a
  grant that fetches nothing refunds its whole charge, which random traffic
  shows happens, so with three or more functions either may hold off the
  refill that a function with no deficit left waits for.
- Head doorbells that name a slot between the written and the decided CQ
  tail are outside the completion proof, and the completion engine can take
  one, because it checks a head against its own tail. The bind module in
  the testbench reports such a doorbell as an error.
- The tag pool tells a tag allocated since reset from one that is not by an
  allocation mark, and its state RAM is not cleared by reset, so the mark
  is right only while tags are allocated in the order the free list hands
  them out, which the tag pool proof assumes. A completion from firmware or
  the back end for a tag not allocated since reset meets the phase the RAM
  held before, and top_hw_reset sends one on purpose. An earlier form of the
  tag pool's bind module, which checked that every back-end message names a
  tag allocated since reset, failed top_fetch_drr on a message naming tag 97
  before any allocation of tag 97. The cause has not been found.
- By reading the RTL, ocn_tag_pool holds its allocation ready high while
  i_rst_n is low. The parser sends nothing in reset, so nothing is taken.
- Data and list reads of a function already queued in the data mover, the
  PRP and SGL engines or the host read port when its reset starts can still
  be issued, and the interface specification (Controller reset and FLR)
  gives no number for them. Only SQE fetch reads are limited, to the 2 in
  the AR register, which the host monitor checks in every test.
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
  shift that lost its upper word. The operation is now built in one
  assignment. Other places where a wide packed struct is filled field by
  field have not been searched for the same fault, which shows only in the
  coverage build that make test uses.
- Seed 33 of make test-seeds fails on the same assumption of the arbiter's
  service proof as top_sq_delete_race.
- Seed 50 of make test-seeds fails on a limit of the reference model, which
  takes an FLR to start when CTL_FLR is accepted. The block dispatched an
  I/O command of the function in that cycle, which the specification allows
  (Ordering and collisions).
- top_random_full reached a PRP list chained over two list pages only 3
  times in 50 seeds, because the list offset is drawn evenly over the page.
  It holds no command at the back end until the end and writes no invalid
  doorbell, which top_random_N still covers.
- top_wrr (about 140 s of CPU time) runs longer than the two minutes aimed
  at for a top-level test. Its 20,000 SQEs take about 500,000 cycles,
  because the host write port lets at most 24 CQE writes be outstanding,
  and more CQs do not lift that limit.
- Mutants m012 and m043 survive and are waived as equivalent, with their
  reasons in dv/mutants/waivers.txt. Mutant m037 survives its unit test and
  is proved equivalent by eqy (dv/mutants/m037.eqy), which the mutant run
  repeats. The table holds 41 rows, of which 15 sit on data lines, short of
  half, because the first 30 were drawn without regard to kind.
