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
| CQ deletion refused while SQs are bound | top_cq_delete |
| Abort of commands in the SQ, queued and at the back end, with the I/O tags exhausted, with four AERs held, and with the table full | top_abort, top_abort_tags_exhausted, top_abort_aer, top_abort_busy |
| List read, data write and data read errors | top_xfer_errors |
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
| All 4,096 tags held over 64 functions, the next I/O and admin command refused by their credits, then every command released at once | top_tag_full_depth |
| Data mover deficit round robin in bytes by DMA weight, both directions | top_dma_drr |
| A flooding function and one never draining its CQ beside a light function | top_isolation |
| Constrained-random traffic on fixed seeds: many functions and queues, queue sizes from 2 entries, lengths up to MDTS, PRP lists, random host latency, back-end completions out of order with transfers cut at random byte offsets, error statuses and back-pressure | top_random_1, top_random_2, top_random_3 |

Tests that fail are listed in dv/known_issues.txt and under Known issues
below. Every unit also has its own testbench in dv/unit.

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
| 4 KB random reads, one function, 64 SQs at depth 32: host W channel busy | at least 90% | 100.0% | make test (top_throughput) |
| the same: cycles per completed command | at most 142 | 129.9 | make test (top_throughput) |
| Light function doorbell to dispatch, 99.9th percentile, another function saturating reads | at most 1,133 cycles | 696 cycles | make test (top_light_latency_reads) |
| the same, another function saturating writes | at most 1,133 cycles | 841 cycles | make test (top_light_latency_writes) |
| Host data bytes per function, eight functions at equal DMA weight, four with 4 KB and four with 128 KB reads, 200,000 cycles | 12.5% plus or minus 1.5% each | 12.3% to 12.7% | make test (top_fairness) |
| Weighted round robin classes over 20,000 SQEs, weights 4, 2 and 1, share over weight share | 0.98 to 1.02 | high 1.000, medium 1.000, low 1.000 | make test (top_wrr) |
| Line and branch coverage of rtl/, over the tests that passed in one partial run | at least 90% of each | 97.7% of lines (1,195 of 1,223), 98.1% of branches (1,883 of 1,920) | make coverage |
| Cover points of doc/test_plan.rst hit, same run | all 118 | 101 | make coverage |

The throughput window is 40,000 cycles after 10,000 of warm-up. The
light-function figures come from 300 samples each, so their 99.9th
percentile by nearest rank is the largest sample. Fairness counts host W
data bytes only. The weighted round robin run keeps every SQ backlogged with
a tag cap of 128 and SQ sizes of 100, 124 and 128 entries, whose wraps cut
reads short of 8 SQEs.

Each of these tests takes between 70 and 140 seconds of CPU time on one core,
and top_wrr and top_throughput take more than the two minutes aimed at for a
top-level test (see Known issues). The specified windows are kept.

## Synthesis

make synth runs the synthesis step of the stock OpenROAD flow for ASAP7 on
the full-size default build (syn/config.mk, Yosys with the slang front end),
then OpenSTA at the slow corner with syn/constraint.sdc: one 533 MHz clock,
input and output delays of 30% of the period on every port as maximum and 0
as minimum. It prints the cell count, the area, the macro count, the worst
setup slack of each path group (reg2reg, in2reg, reg2out, in2out) and the
failing endpoints by unit, and fails when any of these is missing. The flow
runs in `$(BUILD)/synth`, and the path details are written to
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

The full-size run below was made on the tree before the timing fixes of
the units, on a shared machine (about two hours). Its failing paths were
then fixed unit by unit and checked with `make synth TOP=<module>`.

| make synth, full-size default build | Figure |
|---|---|
| cells | 1,391,520 |
| area | 420,051 um2 (of which 875 register-file macros) |
| worst setup slack, reg2reg, as synthesized and resized | -26,088.6 ps, -10,380.0 ps |
| worst setup slack, in2reg and reg2out | +745.4 ps, +882.1 ps |
| failing endpoints after resizing | 19,581 in ocn_tag_pool, ocn_intr, ocn_fetch_arb, ocn_dma, ocn_cpl, ocn_host_rd, ocn_qctx, ocn_sqe_fetch, and from ocn_dma into ocn_tag_pool |

The causes were nets into RAM macro pins (an address, write mask or lane
select driving up to 492 macro pins), the interrupt unit's 1,024-way flag
selects, and the data mover's context lookup request decided in the same
cycle as it addressed every bank of the tag pool's context RAMs. The RAM
wrappers now give every bank its own address and mask and every group of 8
banks its own write data, the tag pool and completion engine address each
RAM from its own register copy, the interrupt unit reads its flags through
registered one-hot selects, and the lookup request is registered. After
these changes every unit synthesized alone meets 533 MHz at the slow corner
(worst slack of any group, resized):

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
| ocn_rst_err | +376.4 ps | ocn_fetch_arb | -185.4 ps (fails) |

Each unit figure was taken when that unit's fixes were made. Those taken
before the switch to hierarchical mapping with the area script used flat
mapping and the speed script. The small changes merged afterwards (the
reset drain's doorbell and credit tracking, the tag pool's release rule,
the interrupt unit's event count, the registered lookup request) have not
been synthesized. The top of ocn_dma has no unit figure, ocn_fetch_arb
still fails, and the full-size build has not been synthesized again after
the fixes (see Known issues).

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

## Build and test

The test command is `bash .ci/run`. It installs what is missing, then runs
the targets below and closes with one line `N passed, N failed`.

| Target | What it does |
|---|---|
| make lint | Verilator -Wall and slang on the default build and on the build with SGL, PI and virtualization left out (rtl/ocn_lean.f); waivers with reasons in rtl/lint_waivers.vlt |
| make test | every unit test and every top-level test in dv/tb/tests.list, Verilator with assertions and coverage on, random initial state, fixed seed, and the reference model on its own cases in dv/cases (model_cases) |
| make elab | Yosys (read_slang) on both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| make coverage | the coverage data left by make test merged with verilator_coverage, the figures of rtl/ printed per unit and the cover points of doc/test_plan.rst checked; fails below 90% of lines or of branches, on a listed cover point not hit, on a test that did not pass, and on missing or stale data |
| make formal | the SymbiYosys proofs |
| make test-seeds SEEDS="4 5 6" | the random traffic test on further seeds, outside CI |
| make mutants-ci | the drawn RTL mutants of the units listed in dv/mutants/enabled.txt (deliberate test bugs, applied only to copies) |
| make model | the two Murphi models in dv/murphi (outside CI; needs the rumur package) |
| make synth | synthesis of the full-size default build for ASAP7 in the stock OpenROAD flow, then OpenSTA at 533 MHz at the slow corner (outside CI; needs the flow in FLOW_HOME) |

make test runs its builds and tests in one queue of JOBS slots (JOBS is the
number of cores unless set). The top-level build goes first, then the unit
tests with the largest sources first, then the lean build and the top-level
tests, which wait for their build. dv/tb/tests.list is kept in order of run
time, longest first. The Verilator run-time library is compiled once per
build folder and linked into every testbench. Generated C++ is compiled at
-O1 and code that Verilator marks as run once at -O0, in 8 groups for the
top level and in 2 for a unit testbench. Tracing is off and random initial
state stays on. Every build
counts Verilator's line, branch and user coverage points (toggle coverage is
off), so each test leaves build/test/NAME/coverage.dat, and make coverage,
run after make test, only merges and checks these files. The mutant runs
build without coverage (COVERAGE=0). make lint and make elab check their two
file lists side by side.

A top-level test with a second column in dv/tb/tests.list fails as a watchdog
once its run passes that simulated time, which is three times that of its
passing run at seed 1. A mutant run fails the same way at twice the
simulated time of its test's passing run on the clean tree, which is taken
from make test unless a source file is newer. TEST_TIMEOUT (600 s of wall
time) stays as a backstop.

The run time of each CI target was measured with JOBS=2 on a shared
eight-core machine, in CPU seconds, because the wall time there depended on
the load from other jobs. The two-core wall times are estimates from the CPU
seconds and the order of the jobs.

| Target | CPU time | Estimated wall time on two cores |
|---|---|---|
| make lint | 31 s | 25 s |
| make test | 3,040 s, plus about 90 s for top_tag_full_depth, which used to run to its 600 s wall-clock limit | 26 min |
| make elab | 89 s | 65 s |
| make mutants-ci | 3,450 s, estimated from 8 of its 41 mutant runs and the unit builds of make test | 29 min |

A full .ci/run on a fresh clone with JOBS left at the core count took 16
minutes of wall time on an eight-core machine, with about 101 minutes of CPU
time in all, before make test built with coverage and before coverage and
formal joined .ci/run.

.ci/run of this tree (commit 5e8b1ce) was started on a fresh clone with an
empty HOME, pinned to two cores (taskset -c 0,1) with JOBS=2, on the
eight-core machine while other jobs kept its load average at about 25.
After 45 minutes only make lint had finished, in 70 s of wall time and 32
CPU seconds, and make test had finished 16 of its unit tests, so neither
the two-core wall time nor the CPU seconds of test, elab, coverage, formal
and mutants-ci were measured. The figures in the table above are from
before coverage was added to make test.

In make test, about 1,990 CPU seconds go to compiling the testbenches (30 s
for the run-time library, 400 s for the top level, 230 s for the lean build
and 1,330 s for the 24 unit testbenches) and about 1,050 s to running them. The five measured-target
tests take about 500 s of that.

The tools are Verilator 5.052, slang, Yosys with read_slang, and rumur from
Debian. The layout flow is not set up yet.

Coverage counts Verilator's line and branch points in rtl/ only. A line
point is a block of statements, which includes every case item and every arm
of an if and else-if chain. A branch point is one arm of a two-way if or of
a conditional operator. Exclusions are listed with their reasons in
dv/coverage_exclusions.txt, and an exclusion that matches no point fails the
run. The cover points of doc/test_plan.rst are SVA cover properties in
dv/tb/tb_ocn_cover.sv (the top's ports) and dv/tb/tb_ocn_cover_units.sv
(bound into units), read from the merged data by their labels, because
get_coverage() returns 0 in Verilator.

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
| rtl/ | one folder per unit, the library in rtl/lib, the package in rtl/pkg, file lists rtl/ocn.f and rtl/ocn_lean.f |
| dv/unit/ | unit testbenches |
| dv/tb/, dv/model/ | top-level testbench and the C reference model |
| dv/cases/ | hand-written cases for the reference model |
| dv/coverage_exclusions.txt | coverage exclusions with their reasons |
| dv/murphi/ | protocol models |
| dv/mutants/ | mutant table, enabled units and waivers |
| doc/ | specification and design documents (reStructuredText) |
| sw/include/ | register header |
| syn/ | synthesis config, SDC, timing script and the simulation models of the platform's RAM macros |
| scripts/ | the scripts behind the make targets |

## Known issues

Each line is a failing test, a feature not yet built, a target not yet met
or measured, or a weakness found by a test or by reading the RTL.

- ocn_fetch_arb fails 533 MHz when synthesized alone (make synth
  TOP=ocn_fetch_arb) after two attempts. The first moved the SQ state
  select out of the list unit's write stage and left -300.4 ps reg2reg,
  from that stage through the SQE refunds into the selector's deficit
  update. The second registered the refunds and left -108.3 ps reg2reg,
  from the list unit's SQ metadata RAM output through the credit return
  into the per-queue I/O credit counts (io_used_r of ocn_fetch_arb_credit),
  and -185.4 ps in2reg, from the function configuration input into the same
  counts with the 30% input budget. The credit return would need to be
  registered in the credit unit.
- Timing at 533 MHz is not shown for the whole design after the fixes. The
  only full-size make synth run was made before them and failed by
  10,380.0 ps after resizing (see Synthesis). Every other unit synthesized
  alone meets timing, but the top of ocn_dma (its dispatch logic and
  ocn_dma_done) has no unit figure, because ocn_dma did not finish
  technology mapping in the time available. Paths between units are timed
  only in the full-size run, and the unit runs bound them only through the
  30% port budgets. By reading the RTL, the arbiter's list unit also writes
  its next and previous link RAMs at an address chosen late in its write
  stage, which drives the macros' lane mask, the kind of net that made the
  tail RAM write of ocn_sqe_fetch fail by 107 ps before it was registered.
  Before placement the flow builds no buffer tree, so the figures are
  without wire load and without buffering of nets into macro pins.
- make coverage has not passed. The figures under Measured results come from
  one make test run (JOBS=2, on a machine loaded by other jobs, 5,168 CPU
  seconds and 128 minutes of wall time), with the fetch_arb, fw_if and intr
  unit tests rerun with scripts/run_test.sh (fetch_arb and fw_if after an
  edit of that script broke them in the run, intr after ocn_intr was left
  out of line coverage). Four top-level tests were stopped by the 600 s
  wall-time limit under that load (top_wrr, top_light_latency_reads,
  top_light_latency_writes, top_tag_partition), and the tests listed below
  failed, so their data is not counted. ocn_intr.sv was still measured in
  the top-level tests of that run. These 17 cover points were not hit: every
  BAR0 back-pressure point, the B and R back-pressure points of the host and
  buffer ports, cov_bp_fw_done, cov_bp_fw_xfer, cov_aqa_kept_after_reset,
  cov_reset_hw_access, cov_reset_flr_access, cov_status_internal_error,
  cov_tags_all_in_flight and cov_tags_overflow_exhausted. The BAR0 driver
  and the block's B and R readies may never hold back, in which case those
  points cannot be hit by this testbench, and the two reset access points
  may be defined one cycle earlier than the tests offer their access. No
  test was written for the points still missing.
- .ci/run lists make formal, which this tree does not have yet, so that
  target fails until the proofs land.
- Formal proofs (the three invariants at four queues and eight tags, and
  bounded service) are not set up. The queue sizes are package constants, so
  small-size proofs need a reduced package first. Place and route has not
  been run.
- By reading the RTL against rule 4 of the protocol models: the SQ delete
  marker does not wait for an SQ tail doorbell or arbiter notification of
  that SQ already past the register checks. The path is a few cycles long
  against the steps of the delete that follow, so the order holds by margin
  and is not enforced. The reset drain does wait for these doorbells and for
  every SQE between grant and parser (rule 10). Rule 6 (no SQE behind its
  delete marker) is checked by the sqe_fetch unit test but not asserted in
  the RTL.
- SQE fetch reads of a function that are queued in the fetch engine or the
  host read port when its reset starts are still issued, up to its fetch
  limit, while the interface specification (Controller reset and FLR)
  allows at most 2 reads queued at the host port. top_drain_inflight shows
  one such read when the host holds ARREADY low. The reference model does
  not check late reads.
- top_sgl_fairness has not been run against a planted fault, so it is not
  shown that it would catch a missing per-burst charge, because the SGL
  function is also held back by its limit of 4 list reads.
- The reference model cannot predict which status wins when one transfer
  meets two errors of different kinds, and reports a host read error on SGL
  descriptors read ahead but never used as a model limit. No test does
  either. The random traffic keeps the memory page size at 4 KB and runs no
  SGL, PI, deletes or resets. An FLR in the last two cycles of a controller
  reset is not covered.
- Line coverage changes what Verilator 5.052 simulates in ocn_intr. Built
  with it, the intr unit test sends the MSI-X write of vector 6 with AWUSER 2
  at cycle 3345, and top_tag_full_depth, top_throughput, top_fairness,
  top_random_1 and top_random_2 fail on MSI-X writes the model does not
  expect, while the same tests pass when built without coverage
  (COVERAGE=0). Leaving lines 360 to 500 of ocn_intr.sv (the issue logic)
  out of line coverage was enough in the unit test, where neither random
  initial state nor the cover points mattered. The whole file is now left out
  (dv/coverage.vlt), so its lines are not measured, and the intr unit test
  passes again. This has not been rerun at the top level, and those tests, with top_isolation, top_random_3 and
  top_func_views, which reached their watchdogs in the same run, are listed
  in dv/known_issues.txt.
  The cause in ocn_intr, or in Verilator, is not found.
- top_wrr (about 140 s of CPU time) runs longer than the two minutes aimed
  at for a top-level test. Its 20,000 SQEs take about 500,000 cycles, because
  the host write port lets at most 24 CQE writes be outstanding, so at the
  specified host latency one Flush completes about every 22 cycles. More
  CQs do not lift that limit, and the test has no setting that raises it.
  top_throughput now ends with a controller reset after its window, and the
  commands still in flight end with the drain.
- On a two-core machine, lint, test and elab are estimated at about 32
  minutes, far above the ten minutes aimed at, and mutants-ci at about 29
  minutes more (see Build and test).
- Mutants m012 and m043 survive and are waived as equivalent, with their
  reasons in dv/mutants/waivers.txt. Mutant m037 survives its unit test and
  is proved equivalent by eqy (dv/mutants/m037.eqy), which the mutant run
  repeats. The table holds 41 rows, of which 15 sit on data lines, short of
  half, because the first 30 were drawn without regard to kind.
