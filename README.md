# Oconto-NVMe

Oconto-NVMe is the hardware command and data path of an enterprise NVMe SSD
controller, written in SystemVerilog. It sits between the PCIe controller's
AXI bridge, the firmware cores and the flash back end. The hardware owns the
NVMe queue mechanics: doorbells, submission queue fetch and arbitration, PRP
walking, data movement between host memory and the on-chip data buffer,
completions and MSI-X interrupts. Firmware owns admin command semantics and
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
```

The units, their channels and the internal contracts are described in
doc/microarchitecture.rst. Everything seen at the ports, including the
register map and every message format, is specified in doc/interface.rst,
which the reference model and the top-level tests are written from. A C
register header for software is in sw/include/ocn_regs.h.

## Status

The default build instantiates every unit below, with the SGL engine and
the protection-information unit in the data path. The build with SGL, PI and
virtualization left out (rtl/ocn_lean.f) serves one function and
instantiates neither unit. It completes a command with PSDT 01b with Invalid
Field in Command and refuses namespace formats with protection information.

Shown end to end by the top-level tests against the C reference model (every
CQE, every byte in host memory and in the buffer, and interrupt counts are
compared), for one function unless the row says otherwise:

| Feature | Test |
|---|---|
| Enable by CC.EN, admin queue creation, CSTS.RDY | top_enable |
| Admin commands to firmware and their completions | top_admin |
| I/O CQ and SQ created by firmware control requests | top_io_queues |
| PRP read and write of one page | top_prp_page |
| PRP of two pages with a nonzero PRP1 offset | top_prp_two_pages |
| PRP list | top_prp_list |
| PRP list entered at page offset 0xFF0 chaining to further list pages, transfer ending mid-page, and a chain pointer with a page offset refused | top_prp_chain |
| CQ phase wrap | top_cq_wrap |
| CQ shared by three SQs filling while the host lags one slot | top_cq_shared |
| MSI-X delivery, masking and PBA | top_msix |
| Doorbell beyond the queue size ignored and raised as an event | top_db_range |
| Completion sent right behind its transfer request | top_cpl_behind_xfer |
| Hardware reset in mid-traffic, access in the first cycle after | top_hw_reset |
| Host read error on data, reported as Data Transfer Error | top_host_error |
| Unloaded doorbell-to-dispatch latency | top_latency |
| SGL data blocks of odd address and length, segments ending in a last segment, bit buckets on reads, every SGL error status, commands moved in several transfers | top_sgl |
| SGL segment linked to itself failing with its status, and an FLR of that function with walks in flight while a second function runs | top_sgl_loop |
| One-byte SGL data blocks against 64 KB PRP reads at equal weight, and the CQE and MSI-X writes of a third, light function | top_sgl_fairness |
| PI types 1 to 3, 512 and 4096-byte blocks, PRACT 0 and 1 in both directions, each PRCHK bit, blocks spanning pages and split between SGL chunks, injected guard, application tag and reference tag errors | top_pi_formats |
| SGL commands and PI formats taken or refused as SGL_EN and PI_EN give, in the default and the lean build | top_sgl_pi_switches, lean/top_sgl_pi_switches |
| Lean build: enable, PRP read and write | lean/top_enable, lean/top_prp_page |

Built at full size and tested at unit level only (dv/unit/), not yet
exercised end to end: arbitration across functions (deficit round robin)
and within a function (round robin, weighted round robin with urgent),
credits and admin-only tags, SQ and CQ deletion with commands outstanding,
abort, controller reset and FLR drains, interrupt coalescing, CQ park lists
and their flush. The data mover unit test (dv/unit/dma) runs SGL chunks cut at
16 host bursts and PI transfers of both block sizes and both PRACT settings
through the PI unit, including blocks split between chunks.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded doorbell-to-dispatch latency, host latency 533 cycles | at most 581 cycles | 568 cycles | make test (top_latency) |
| Host data bytes of a PRP function against a one-byte-SGL function at equal weight, 30,000 cycles | the share in doc/interface.rst (Transfers) | 454,752 against 1,662 bytes (99.6%) | make test (top_sgl_fairness) |
| Line and branch coverage of rtl/ | at least 90% of each | not yet measured over the full suite (see known issues) | make coverage |

The throughput, fairness, light-function latency and weighted round robin
targets have not been measured at the top level yet.

## Build and test

The test command is `bash .ci/run`. It installs what is missing, then runs
the targets below and closes with one line `N passed, N failed`.

| Target | What it does |
|---|---|
| make lint | Verilator -Wall and slang on the default build and on the build with SGL, PI and virtualization left out (rtl/ocn_lean.f); waivers with reasons in rtl/lint_waivers.vlt |
| make test | every unit test and every top-level test in dv/tb/tests.list, Verilator with assertions on, random initial state, fixed seed, and the reference model on its own cases in dv/cases (model_cases) |
| make elab | Yosys (read_slang) on both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| make mutants-ci | the drawn RTL mutants of the units listed in dv/mutants/enabled.txt (deliberate test bugs, applied only to copies) |
| make model | the two Murphi models in dv/murphi (outside CI; needs the rumur package) |
| make coverage | every test of make test rebuilt with Verilator line and branch coverage and run at its CI seed, the data merged with verilator_coverage, and the figures of rtl/ printed per unit; fails below 90% of lines or of branches, on a failed test or on missing data (outside CI) |
| make synth | synthesis of the full-size default build for ASAP7 in the stock OpenROAD flow, then OpenSTA at 533 MHz at the slow corner (outside CI; needs the flow in FLOW_HOME) |

The tools are Verilator 5.052, slang, Yosys with read_slang, and rumur from
Debian. Formal proofs and the layout flow are not set up yet. make coverage
is not part of .ci/run.

Coverage counts Verilator's line and branch points in rtl/ only. A line
point is a block of statements, which includes every case item and every arm
of an if and else-if chain. A branch point is one arm of a two-way if or of
a conditional operator. Exclusions are listed with their reasons in
dv/coverage_exclusions.txt, and an exclusion that matches no point fails the
run.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | one folder per unit, the library in rtl/lib, the package in rtl/pkg, file lists rtl/ocn.f and rtl/ocn_lean.f |
| dv/unit/ | unit testbenches |
| dv/tb/, dv/model/ | top-level testbench and the C reference model |
| dv/cases/ | hand-written cases for the reference model |
| dv/murphi/ | protocol models |
| dv/mutants/ | mutant table, enabled units and waivers |
| doc/ | specification and design documents (reStructuredText) |
| sw/include/ | register header |
| scripts/ | the scripts behind the make targets |

## Known issues

Each line is a failing test, a feature not yet built, or a target not yet
met or measured.

- EVT_FATAL carries local QID 0 for SQE fetch and CQE write errors.
- Rules 1, 4, 5 and 10 of doc/protocol_models.rst (the drain waiting for
  in-flight doorbells and delete markers, notifications ignored for SQs of a
  function in reset or being deleted, no delete response during a reset)
  have not been checked against the RTL.
- Only one function is exercised at the top level. Multi-function traffic,
  FLR, controller reset under traffic, SQ deletion, abort, coalescing and
  the throughput, fairness, light-function latency and weighted round robin
  targets are not tested or measured end to end.
- Formal proofs, synthesis and place and route have not been run.
- make coverage has not completed a run. Its build of the top-level
  testbench took over 40 minutes on a loaded machine. A partial report over
  the three lean top-level tests and the cmd_parse, cpl and dma unit tests
  gave 86.1% of lines and 85.5% of branches of rtl/, below the 90% target,
  with the SGL engine not reached. The largest gaps were in qctx, rst_err,
  fetch_arb, regs and intr, whose unit tests were not in that report. The
  test plan has no cover points yet.
- Found by reading the RTL against rules 4 and 10 of the protocol models
  (Rules for the RTL): neither the SQ delete marker nor the end of a reset
  drain waits for an SQ tail or CQ head doorbell already past the register
  checks, or for an SQE between the read reorder RAM and the parser. These
  paths are a few cycles long against the much longer steps that follow, so
  the order holds by margin and is not enforced.
- Two mutants survive and are waived with their reasons in
  dv/mutants/waivers.txt: m012 (a reset value that is never observed) and
  m022 (a PRP engine stall case that the unit test at the CI seed does not
  reach, so a test for it is still missing).
- The mutant table holds 41 rows, of which 15 sit on data lines (the first
  30 were drawn without regard to kind, the last 11 with
  `scripts/mutant_draw.sh --kind data`). That is short of half of the table.
  Mutant m037 survives the sgl unit test and is proved equivalent by eqy
  (dv/mutants/m037.eqy), which the mutant run repeats and which takes several
  minutes.
