Interface
=========

Oconto-NVMe is the NVMe queue layer of the controller. The host reaches it
through BAR0 of each PCIe function, and it reads and writes host memory
through one AXI4 master. It parses submission queue entries and hands them to
firmware (admin commands) or to the back end (I/O commands), moves the data
that these agents request between host memory and the on-chip data buffer,
and posts the completions they return as CQEs followed by MSI-X writes.
Firmware programs queues, resources and policies through control requests.

This document specifies what is seen at the ports of ``ocn_top``. It is the
reference for the C model and the top-level tests. NVMe terms (SQE, CQE,
PRP, SGL, phase tag, doorbell) have their meaning from the NVMe base
specification, revision 1.4, and are not repeated here.

Clock, reset and parameters
---------------------------

The block runs on one clock, ``i_clk`` (533 MHz), with one synchronous
active-low reset, ``i_rst_n``. Every input is sampled and every output
changes on the rising edge of ``i_clk``.

.. list-table:: Parameters of ``ocn_top``
   :header-rows: 1
   :widths: 15 10 75

   * - Parameter
     - Default
     - Effect
   * - ``SGL_EN``
     - 1
     - SGL support. With 0, a command with PSDT 01b completes with Invalid
       Field in Command.
   * - ``PI_EN``
     - 1
     - Protection information. With 0, a namespace format with a nonzero PI
       type is refused.
   * - ``VIRT_EN``
     - 1
     - NUM_FUNC functions. With 0, only function 0 exists.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 24 22 10 10 34

   * - Quantity
     - Define
     - Default
     - Reduced
     - Note
   * - Functions
     - ``OCN_NUM_FUNC``
     - 64
     - 4
     - function 0 is the PF, the others are VFs
   * - I/O queue pairs
     - ``OCN_NUM_IOQ``
     - 1,024
     - 8
     - shared pool, assigned to functions in ranges
   * - MSI-X vectors
     - ``OCN_NUM_VEC``
     - 1,024
     - 16
     - shared pool, assigned to functions in ranges
   * - Namespaces
     - ``OCN_NUM_NS``
     - 256
     - 8
     - NSID 1 to NUM_NS, nsidx = NSID - 1
   * - Tags (commands in flight)
     - ``OCN_NUM_TAG``
     - 4,096
     - 64
     - 6 per function for admin commands, the rest for I/O
   * - SQE fetch read slots
     - ``OCN_FETCH_RD_SLOTS``
     - 32
     - 8
     - host read IDs after the list slots
   * - PRP and SGL list read slots
     - ``OCN_LIST_RD_SLOTS``
     - 16
     - 8
     - host read IDs after the data slots
   * - Data read slots
     - ``OCN_DATA_RD_SLOTS``
     - 80
     - 16
     - host read IDs from 0
   * - Host write slots
     - ``OCN_HOST_WR_SLOTS``
     - 64
     - 16
     - host write IDs from 0
   * - Queue entries
     - 
     - 2 to 4,096
     - 2 to 4,096
     - CAP.MQES = 4095
   * - Maximum data transfer
     - 
     - 2 MB
     - 2 MB
     - host data bytes of one command, metadata included
   * - Memory page size
     - 
     - 4 KB to 64 KB
     - 4 KB to 64 KB
     - CC.MPS 0 to 4

Each size can be set by a define when the design is read, and the default
build sets none. The reduced build (``rtl/ocn_small.f``) reads the default
file list and sets the values of the Reduced column. It is the build that is
placed and routed and the one with the shortest simulation runs. Its sizes
are the smallest that keep every mechanism of the default build at work:
several functions with their own queues, vectors and tag reservations, a
shared CQ, more tags than one function can hold, and more read slots than
one SQE fetch, list fetch or data read needs.

The widths of the identifiers follow the sizes, each being the bits of an
index below its count (at least one): function (``FUNC_W``), queue slot
(``QIDX_W``, over NUM_IOQ + NUM_FUNC slots), vector (``VEC_W``), tag
(``TAG_W``), nsidx (``NSIDX_W``) and host AXI ID (``HOST_ID_W``, over the
larger of the read and write slot counts). The BAR0 address has 16 +
``FUNC_W`` bits. The widths of the reduced build are 2, 4, 4, 6, 3 and 5,
and its BAR0 address has 18 bits. The fields of control requests, events and
registers keep the layout of the default build, and every limit below that
is stated for the default sizes (1,024 queues or vectors, 256 namespaces,
4,096 tags, 32 SQE fetch slots, 80 data read slots) stands for the build's
own size.

``ocn_top`` refuses to elaborate a combination it cannot serve. The sizes
must meet these rules:

* NUM_FUNC is 1 to 64, NUM_IOQ and NUM_VEC are 1 to 1,024, and NUM_NS is a
  power of two up to 256.
* NUM_TAG is at most 4,096 and above 6 times NUM_FUNC.
* FETCH_RD_SLOTS is 6 to 63 (the default fetch limit is 6) and
  DATA_RD_SLOTS is 1 to 127.
* LIST_RD_SLOTS and FETCH_RD_SLOTS are powers of two, DATA_RD_SLOTS is a
  multiple of LIST_RD_SLOTS, and DATA_RD_SLOTS + LIST_RD_SLOTS is a multiple
  of FETCH_RD_SLOTS.

Ports
-----

Handshakes
~~~~~~~~~~

The BAR0, host and buffer ports follow AXI4. The firmware and back-end ports
are ready/valid queues: a message passes in a cycle where valid and ready are
both high. The sender holds valid and the payload stable from the cycle valid
rises until the message passes, and the block does the same on its outputs.
The block's ready outputs never depend combinationally on the matching valid
input. Message payloads are packed structs from ``ocn_pkg``, whose fields are
listed under `Messages`_.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, held low for at least 16 cycles

BAR0 slave
~~~~~~~~~~

An AXI4 slave with 64-bit data and a 22-bit address. AXI signals not listed
(AxLOCK, AxCACHE, AxPROT, AxQOS) are not present and are taken as their
defaults.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_bar_awvalid``
     - in
     - 1
     - write address valid
   * - ``o_bar_awready``
     - out
     - 1
     - write address ready
   * - ``i_bar_awid``
     - in
     - 8
     - write ID, returned on ``o_bar_bid``
   * - ``i_bar_awaddr``
     - in
     - 22
     - byte address, bits 21:16 select the function
   * - ``i_bar_awlen``
     - in
     - 8
     - beats minus one
   * - ``i_bar_awsize``
     - in
     - 3
     - 2 (4 bytes) or 3 (8 bytes)
   * - ``i_bar_awburst``
     - in
     - 2
     - 1 (INCR)
   * - ``i_bar_wvalid``
     - in
     - 1
     - write data valid
   * - ``o_bar_wready``
     - out
     - 1
     - write data ready
   * - ``i_bar_wdata``
     - in
     - 64
     - write data, byte lane n holds address bits 2:0 = n
   * - ``i_bar_wstrb``
     - in
     - 8
     - byte strobes
   * - ``i_bar_wlast``
     - in
     - 1
     - last beat of the burst
   * - ``o_bar_bvalid``
     - out
     - 1
     - write response valid
   * - ``i_bar_bready``
     - in
     - 1
     - write response ready
   * - ``o_bar_bid``
     - out
     - 8
     - write response ID
   * - ``o_bar_bresp``
     - out
     - 2
     - OKAY, or SLVERR for an unsupported burst type
   * - ``i_bar_arvalid``
     - in
     - 1
     - read address valid
   * - ``o_bar_arready``
     - out
     - 1
     - read address ready
   * - ``i_bar_arid``
     - in
     - 8
     - read ID, returned on ``o_bar_rid``
   * - ``i_bar_araddr``
     - in
     - 22
     - byte address
   * - ``i_bar_arlen``
     - in
     - 8
     - beats minus one
   * - ``i_bar_arsize``
     - in
     - 3
     - 2 or 3
   * - ``i_bar_arburst``
     - in
     - 2
     - 1 (INCR)
   * - ``o_bar_rvalid``
     - out
     - 1
     - read data valid
   * - ``i_bar_rready``
     - in
     - 1
     - read data ready
   * - ``o_bar_rid``
     - out
     - 8
     - read ID
   * - ``o_bar_rdata``
     - out
     - 64
     - read data, the whole aligned 64-bit word of the beat address
   * - ``o_bar_rresp``
     - out
     - 2
     - OKAY, or SLVERR for an unsupported burst type
   * - ``o_bar_rlast``
     - out
     - 1
     - last beat

Host master
~~~~~~~~~~~

An AXI4 master with 256-bit data and a 64-bit address for every host memory
access: SQE fetch, PRP and SGL list reads, data, CQEs and MSI-X writes. Its
rules are listed under `Host and buffer AXI rules`_.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_host_awvalid``
     - out
     - 1
     - write address valid
   * - ``i_host_awready``
     - in
     - 1
     - write address ready
   * - ``o_host_awid``
     - out
     - 7
     - write ID, unique among writes outstanding
   * - ``o_host_awaddr``
     - out
     - 64
     - byte address
   * - ``o_host_awlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_host_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``o_host_awburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``o_host_awuser``
     - out
     - 6
     - function that the write serves
   * - ``o_host_wvalid``
     - out
     - 1
     - write data valid
   * - ``i_host_wready``
     - in
     - 1
     - write data ready
   * - ``o_host_wdata``
     - out
     - 256
     - write data, byte lane n holds address bits 4:0 = n
   * - ``o_host_wstrb``
     - out
     - 32
     - byte strobes, set for exactly the bytes written
   * - ``o_host_wlast``
     - out
     - 1
     - last beat of the burst
   * - ``i_host_bvalid``
     - in
     - 1
     - write response valid
   * - ``o_host_bready``
     - out
     - 1
     - write response ready
   * - ``i_host_bid``
     - in
     - 7
     - write response ID
   * - ``i_host_bresp``
     - in
     - 2
     - anything but OKAY is an error
   * - ``o_host_arvalid``
     - out
     - 1
     - read address valid
   * - ``i_host_arready``
     - in
     - 1
     - read address ready
   * - ``o_host_arid``
     - out
     - 7
     - read ID, unique among reads outstanding
   * - ``o_host_araddr``
     - out
     - 64
     - byte address
   * - ``o_host_arlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_host_arsize``
     - out
     - 3
     - always 5
   * - ``o_host_arburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``o_host_aruser``
     - out
     - 6
     - function that the read serves
   * - ``i_host_rvalid``
     - in
     - 1
     - read data valid
   * - ``o_host_rready``
     - out
     - 1
     - read data ready
   * - ``i_host_rid``
     - in
     - 7
     - read data ID
   * - ``i_host_rdata``
     - in
     - 256
     - read data
   * - ``i_host_rresp``
     - in
     - 2
     - anything but OKAY is an error
   * - ``i_host_rlast``
     - in
     - 1
     - last beat of the burst

Buffer master
~~~~~~~~~~~~~

An AXI4 master with 256-bit data and a 32-bit address to the on-chip data
buffer. The buffer address space is the one named by ``buf_addr`` in
transfer requests.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_buf_awvalid``, ``i_buf_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``o_buf_awid``
     - out
     - 6
     - write ID, unique among writes outstanding
   * - ``o_buf_awaddr``
     - out
     - 32
     - byte address
   * - ``o_buf_awlen``
     - out
     - 8
     - beats minus one
   * - ``o_buf_awsize``
     - out
     - 3
     - always 5
   * - ``o_buf_awburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``o_buf_wvalid``, ``i_buf_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``o_buf_wdata``
     - out
     - 256
     - write data
   * - ``o_buf_wstrb``
     - out
     - 32
     - byte strobes, set for exactly the bytes written
   * - ``o_buf_wlast``
     - out
     - 1
     - last beat
   * - ``i_buf_bvalid``, ``o_buf_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``i_buf_bid``
     - in
     - 6
     - write response ID
   * - ``i_buf_bresp``
     - in
     - 2
     - anything but OKAY is an error
   * - ``o_buf_arvalid``, ``i_buf_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``o_buf_arid``
     - out
     - 6
     - read ID, unique among reads outstanding
   * - ``o_buf_araddr``
     - out
     - 32
     - byte address
   * - ``o_buf_arlen``
     - out
     - 8
     - beats minus one
   * - ``o_buf_arsize``
     - out
     - 3
     - always 5
   * - ``o_buf_arburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``i_buf_rvalid``, ``o_buf_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``i_buf_rid``
     - in
     - 6
     - read data ID
   * - ``i_buf_rdata``
     - in
     - 256
     - read data
   * - ``i_buf_rresp``
     - in
     - 2
     - anything but OKAY is an error
   * - ``i_buf_rlast``
     - in
     - 1
     - last beat

Firmware queues
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_fw_adm_valid``, ``i_fw_adm_ready``
     - out, in
     - 1, 1
     - admin command queue handshake
   * - ``o_fw_adm``
     - out
     - 531
     - ``adm_cmd_t``: admin SQE or function flush marker
   * - ``i_fw_ctl_valid``, ``o_fw_ctl_ready``
     - in, out
     - 1, 1
     - control request handshake
   * - ``i_fw_ctl``
     - in
     - 155
     - ``ctl_req_t``: control request
   * - ``o_fw_ctl_rsp_valid``, ``i_fw_ctl_rsp_ready``
     - out, in
     - 1, 1
     - control response handshake
   * - ``o_fw_ctl_rsp``
     - out
     - 62
     - ``ctl_rsp_t``: one response for each control request
   * - ``i_fw_xfer_valid``, ``o_fw_xfer_ready``
     - in, out
     - 1, 1
     - firmware transfer and completion queue handshake
   * - ``i_fw_xfer``
     - in
     - 197
     - ``xfer_msg_t``: transfer request or completion for an admin command
   * - ``o_fw_done_valid``, ``i_fw_done_ready``
     - out, in
     - 1, 1
     - firmware transfer done handshake
   * - ``o_fw_done``
     - out
     - 29
     - ``xfer_done_t``: one for each firmware transfer request
   * - ``o_fw_evt_valid``, ``i_fw_evt_ready``
     - out, in
     - 1, 1
     - event handshake
   * - ``o_fw_evt``
     - out
     - 41
     - ``evt_t``: event

Back-end queues
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_be_cmd_valid``, ``i_be_cmd_ready``
     - out, in
     - 1, 1
     - back-end command queue handshake
   * - ``o_be_cmd``
     - out
     - 580
     - ``be_cmd_t``: I/O command or function flush marker
   * - ``i_be_xfer_valid``, ``o_be_xfer_ready``
     - in, out
     - 1, 1
     - back-end transfer and completion queue handshake
   * - ``i_be_xfer``
     - in
     - 197
     - ``xfer_msg_t``: transfer request or completion for an I/O command
   * - ``o_be_done_valid``, ``i_be_done_ready``
     - out, in
     - 1, 1
     - back-end transfer done handshake
   * - ``o_be_done``
     - out
     - 29
     - ``xfer_done_t``: one for each back-end transfer request

Configuration levels
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_msix_en``
     - in
     - 64
     - bit f is the MSI-X Enable bit of function f's configuration space
   * - ``i_func_mask``
     - in
     - 64
     - bit f is the MSI-X Function Mask bit of function f

Both are levels and may change in any cycle. With ``VIRT_EN`` = 0 only
bit 0 is used.

BAR0
----

Function windows
~~~~~~~~~~~~~~~~

Address bits 21:16 select the function and bits 15:0 the offset within its
64 KB window. Every window has the same layout.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Offset
     - Contents
   * - 0x0000 to 0x0FFF
     - controller registers
   * - 0x1000 to 0x7FFF
     - doorbells, 4-byte stride (CAP.DSTRD = 0)
   * - 0x8000 to 0xBFFF
     - MSI-X table, 16 bytes per vector
   * - 0xC000 to 0xC07F
     - MSI-X PBA
   * - 0xC080 to 0xFFFF
     - reserved

With ``VIRT_EN`` = 0 the windows of functions 1 to 63 are reserved.

Access rules
~~~~~~~~~~~~

Each beat of a burst is one access. A beat reads the aligned 64-bit word that
holds its address, so a 32-bit read returns both dwords and the host picks
its half. A write updates a dword only when all four of its strobes are set.
A dword whose strobes are partly set is left unchanged, without error. When
both dwords of a beat are written, the lower address takes effect first, so a
64-bit write to the doorbell area is two doorbell writes, lower first. The
64-bit registers ASQ and ACQ take a 64-bit write as one update.

Bursts must be INCR and must not cross a 4 KB boundary, and the beat
address advances by 2^AxSIZE. A FIXED or WRAP burst is answered SLVERR on every beat and has no effect.
Every other access is answered OKAY.

Reserved space reads zero and ignores writes, and so do register bits not
defined below. Doorbells are write-only and read zero. Reads have no side
effects.

Writes take effect in the order their AW handshakes occur, and reads in the
order of their AR handshakes. A read whose AR handshake follows the B
response of a write sees that write. Between a read and a write that are both
outstanding the order is free.

Controller registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 8 20 52

   * - Offset
     - Name
     - Size
     - Reset
     - Access
   * - 0x00
     - CAP
     - 64
     - 0x0040_0020_1403_0FFF
     - read-only
   * - 0x08
     - VS
     - 32
     - 0x0001_0400
     - read-only, version 1.4.0
   * - 0x0C
     - INTMS
     - 32
     - 0
     - reads zero, writes ignored (MSI-X only)
   * - 0x10
     - INTMC
     - 32
     - 0
     - reads zero, writes ignored
   * - 0x14
     - CC
     - 32
     - 0
     - read-write, see below
   * - 0x1C
     - CSTS
     - 32
     - 0
     - read-only
   * - 0x20
     - NSSR
     - 32
     - 0
     - reads zero, writes ignored (CAP.NSSRS = 0)
   * - 0x24
     - AQA
     - 32
     - 0
     - read-write while CC.EN = 0 and CSTS.RDY = 0
   * - 0x28
     - ASQ
     - 64
     - 0
     - read-write while CC.EN = 0 and CSTS.RDY = 0
   * - 0x30
     - ACQ
     - 64
     - 0
     - read-write while CC.EN = 0 and CSTS.RDY = 0

Every other offset below 0x1000 is reserved. Writes to AQA, ASQ or ACQ while
CC.EN or CSTS.RDY is 1 are ignored.

.. list-table:: CAP
   :header-rows: 1
   :widths: 12 12 10 66

   * - Bits
     - Field
     - Value
     - Meaning
   * - 15:0
     - MQES
     - 4095
     - largest queue holds 4,096 entries
   * - 16
     - CQR
     - 1
     - queues must be physically contiguous
   * - 18:17
     - AMS
     - 01b
     - weighted round robin with urgent supported
   * - 31:24
     - TO
     - 20
     - 10 s for CSTS.RDY to follow CC.EN
   * - 35:32
     - DSTRD
     - 0
     - doorbell stride of 4 bytes
   * - 36
     - NSSRS
     - 0
     - no subsystem reset
   * - 44:37
     - CSS
     - 01h
     - NVM command set
   * - 51:48
     - MPSMIN
     - 0
     - 4 KB
   * - 55:52
     - MPSMAX
     - 4
     - 64 KB

All other CAP bits are zero.

.. list-table:: CC
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - EN
     - enable
   * - 6:4
     - CSS
     - command set, 000b (NVM) is the only value accepted at enable
   * - 10:7
     - MPS
     - page size 2^(12 + MPS), 0 to 4 accepted at enable
   * - 13:11
     - AMS
     - 000b round robin, 001b weighted round robin with urgent
   * - 15:14
     - SHN
     - shutdown notification
   * - 19:16
     - IOSQES
     - stored and reported to firmware, not used by the hardware
   * - 23:20
     - IOCQES
     - stored and reported to firmware, not used by the hardware

While CC.EN is 1, and while the enable sequence runs, a CC write changes only
EN and SHN. A CC write to a function whose controller reset is in progress is
ignored. During that reset CC.EN reads 0, and CSTS.RDY reads 1 when the reset
began with RDY set, or 0 when it began during the enable sequence or after a
refused enable. The hardware always uses 64-byte SQEs and 16-byte CQEs, and
firmware is expected to refuse I/O queue creation when IOSQES is not 6 or
IOCQES is not 4.

.. list-table:: CSTS
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - RDY
     - ready, set at the end of the enable sequence and cleared at the end
       of a controller reset
   * - 1
     - CFS
     - controller fatal status, see `Host errors`_
   * - 3:2
     - SHST
     - shutdown status, written by firmware through ``CTL_SHN_STATUS``
   * - 4
     - NSSRO
     - 0
   * - 5
     - PP
     - 0

.. list-table:: AQA, ASQ, ACQ
   :header-rows: 1
   :widths: 15 15 70

   * - Register
     - Bits
     - Field
   * - AQA
     - 11:0
     - ASQS, admin SQ entries minus one
   * - AQA
     - 27:16
     - ACQS, admin CQ entries minus one
   * - ASQ
     - 63:12
     - admin SQ base address, bits 11:0 read zero
   * - ACQ
     - 63:12
     - admin CQ base address, bits 11:0 read zero

Enable, disable and shutdown
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CC write that changes EN from 0 to 1 while CSTS.RDY is 0 starts the enable
sequence. The hardware first checks CC and AQA. If CC.CSS is not 000b, CC.MPS
is above 4, CC.AMS is above 001b, or ASQS or ACQS is 0, the enable fails.
CSTS.CFS is then set, RDY stays 0 and firmware gets ``EVT_FATAL`` with cause
3. Otherwise the hardware creates the admin SQ and admin CQ of the function
from AQA, ASQ and ACQ, sets CSTS.RDY, and then raises ``EVT_CC_CHANGE`` with
the CC value. The admin CQ is bound to global vector vbase (local vector 0)
with interrupts enabled. It keeps that global vector until the next enable,
even when ``CTL_FUNC_RES`` moves vbase. This holds even for a function
without vectors, whose admin CQ then raises no interrupt (see `Interrupts`_).
Doorbells are accepted from the cycle RDY reads 1. No cycle bound is given
for the sequence other than CAP.TO, and it normally takes a few tens of
cycles.

A CC write that clears EN while EN is 1 starts a controller reset, whose steps
are described under `Resets`_. ``EVT_CC_CHANGE`` is raised at its start with
the new CC value, and ``EVT_RESET_DONE`` at its end, in the same cycle
CSTS.RDY falls. If EN is cleared during the enable sequence, ``EVT_CC_CHANGE``
is raised at that CC write and the sequence completes first, without an
``EVT_CC_CHANGE`` of its own. The reset then runs if EN is still 0, so RDY is
never seen set, and firmware gets one ``EVT_CC_CHANGE`` with EN clear followed
by ``EVT_RESET_DONE``. At the end of the reset CC
reads 0, CSTS reads 0 (RDY, CFS and SHST cleared), and AQA, ASQ and ACQ keep
their values.

A CC write that changes SHN while CSTS.RDY is 1 raises ``EVT_CC_CHANGE`` with
the new CC value. The hardware does nothing else for a shutdown, so commands
keep flowing, and CSTS.SHST changes only when firmware sends
``CTL_SHN_STATUS``. A CC write that changes EN and SHN together raises one
event.

Doorbells
~~~~~~~~~

The doorbell of local queue y sits at 0x1000 + 8y (SQ y tail) and
0x1000 + 8y + 4 (CQ y head). The value is bits 15:0 of the written dword, and
bits 31:16 are ignored.

A local QID maps to a global queue slot (qidx) through the function's queue
range (qbase, qcount) set by ``CTL_FUNC_RES``. QID 0 is the admin queue, at
qidx 1024 + function. QID q of 1 or more maps to qidx qbase + q - 1 and
exists only if q is at most qcount and the queue has been created. SQ y and
CQ y share the qidx but exist separately.

A doorbell write is ignored, without an event, while its function is not
ready (CSTS.RDY = 0), in controller reset or FLR. An SQ tail write to an SQ
being deleted is also ignored without an event. Otherwise the checks below
are made. A write that fails one is ignored and raises the event shown, with
the reason in its info field.

.. list-table::
   :header-rows: 1
   :widths: 35 20 10 35

   * - Check
     - Event
     - Reason
     - Made by
   * - queue y does not exist
     - ``EVT_SQ_DB_INVALID`` or ``EVT_CQ_DB_INVALID``
     - 0
     - register unit, at the write
   * - value not below the queue size
     - same
     - 1
     - register unit, at the write
   * - CQ head outside the range from the current head to the written tail
     - ``EVT_CQ_DB_INVALID``
     - 2
     - completion engine, in order with completions to that CQ

The range of the last check is circular and includes both ends, so writing
the current head again is accepted and does nothing. The written tail is the
slot after the last CQE whose beat has been taken on the host W channel
(WVALID and WREADY high). A CQE whose AW has been taken but whose beat has
not does not count, because the host cannot have read it, so a head that
names a slot past it is refused and the head is kept. A beat taken before
the W handshake of the doorbell's BAR write always counts. For a beat taken
later, the order is free. A valid SQ tail write is stored
and makes the SQ eligible for fetch. A tail is taken as written, so every
entry from the SQ's fetch position up to the new tail, modulo the queue size,
is fetched. A valid CQ head write frees the CQ slots up to the new head.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

A function owns vcount vectors set by ``CTL_FUNC_RES``. Its local vector v,
below vcount, is global vector vbase + v and has the table entry at
0x8000 + 16v. Entries at v of vcount or more are reserved.

.. list-table:: MSI-X table entry
   :header-rows: 1
   :widths: 12 20 68

   * - Offset
     - Field
     - Meaning
   * - +0
     - Message Address
     - bits 31:2 writable, bits 1:0 read zero
   * - +4
     - Message Upper Address
     - bits 63:32 of the address
   * - +8
     - Message Data
     - 32-bit data of the MSI-X write
   * - +12
     - Vector Control
     - bit 0 is the mask, bits 31:1 read zero

After a hardware reset the address and data fields read zero until written,
and every mask bit is 1. The PBA holds the pending bit of local vector v at
bit v mod 64 of the 64-bit word at 0xC000 + 8 (v / 64). It is read-only, and
bits at v of vcount or more read zero.

Messages
--------

Fields are listed most significant first, with their bit positions in the
packed struct as SystemVerilog packs them.

Common fields
~~~~~~~~~~~~~

.. list-table:: ``status_t`` (15 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 14
     - ``dnr``
     - Do Not Retry
   * - 13
     - ``more``
     - More
   * - 12:11
     - ``crd``
     - Command Retry Delay
   * - 10:8
     - ``sct``
     - status code type (``sct_e``)
   * - 7:0
     - ``sc``
     - status code

The 15 bits are CQE dword 3 bits 31:17 in the same order. Status produced by
the hardware always has DNR 1 for an error, M 0 and CRD 0. Status given by
firmware or the back end is copied unchanged.

.. list-table:: Enumerations
   :header-rows: 1
   :widths: 20 80

   * - Type
     - Values
   * - ``sct_e``
     - 0 generic, 1 command specific, 2 media and data integrity, 3 path
   * - ``dir_e``
     - 0 ``DIR_H2B`` (host to buffer), 1 ``DIR_B2H`` (buffer to host)
   * - ``xdir_e``
     - 0 none, 1 H2B, 2 B2H, 3 ``XDIR_REQ`` (taken from the first transfer)
   * - ``qclass_e``
     - 0 urgent, 1 high, 2 medium, 3 low
   * - ``cm_kind_e``
     - 0 ``CM_CMD`` (command), 1 ``CM_FLUSH`` (function flush marker)
   * - ``xm_kind_e``
     - 0 ``XM_XFER`` (transfer request), 1 ``XM_CPL`` (completion)
   * - ``xdone_code_e``
     - 0 ``XD_OK``, 1 ``XD_ERROR``, 2 ``XD_REJECT``, 3 ``XD_ABORT``
   * - ``ctl_rc_e``
     - 0 ``CR_OK``, 1 ``CR_INVALID``, 2 ``CR_BUSY``, 3 ``CR_ABORTED``,
       4 ``CR_NOT_FOUND``
   * - ``evt_type_e``
     - 0 ``EVT_SQ_DB_INVALID``, 1 ``EVT_CQ_DB_INVALID``, 2 ``EVT_CC_CHANGE``,
       3 ``EVT_STRAY_CPL``, 4 ``EVT_MSIX_ERROR``, 5 ``EVT_FATAL``,
       6 ``EVT_RESET_DONE``

An SQE travels as 512 bits in which bits 8k + 7 to 8k hold byte k of the
entry as read from host memory. Dword n of the SQE is bits 32n + 31 to 32n,
so the opcode is bits 7:0, PSDT bits 15:14, CID bits 31:16 and NSID bits
63:32.

Admin command out
~~~~~~~~~~~~~~~~~

.. list-table:: ``adm_cmd_t`` on ``o_fw_adm`` (531 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 530
     - ``kind``
     - ``CM_CMD`` or ``CM_FLUSH``
   * - 529:524
     - ``func``
     - function
   * - 523:512
     - ``tag``
     - tag of the command, used in every transfer and the completion
   * - 511:0
     - ``sqe``
     - the admin SQE as fetched

A flush marker carries only ``func``, and its other fields carry no meaning.
It follows every admin command of that function sent before the function
entered controller reset or FLR, and no admin command of the function
follows it until the function is enabled again.

Back-end command out
~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``be_cmd_t`` on ``o_be_cmd`` (580 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 579
     - ``kind``
     - ``CM_CMD`` or ``CM_FLUSH``
   * - 578:573
     - ``func``
     - function
   * - 572:561
     - ``tag``
     - tag of the command
   * - 560:545
     - ``sqid``
     - local SQID the command was fetched from
   * - 544:537
     - ``nsidx``
     - NSID minus 1, or 0 for a broadcast NSID
   * - 536:513
     - ``host_len``
     - host data length in bytes for an LBA-based command, else 0
   * - 512
     - ``pi_en``
     - protection information applies to the command
   * - 511:0
     - ``sqe``
     - the I/O SQE as fetched

A flush marker carries only ``func``, with the same ordering as on the admin
queue. I/O commands leave in the order they pass the parser, which for one
SQ is queue order.

Transfer requests and completions in
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware (``i_fw_xfer``) and the back end (``i_be_xfer``) each send transfer
requests and completions on one ordered queue. The block handles the
messages of one queue in their order, so a completion that follows a
transfer request of the same tag always finds that transfer recorded.

.. list-table:: ``xfer_msg_t`` (197 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 196
     - ``kind``
     - ``XM_XFER`` or ``XM_CPL``
   * - 195:184
     - ``tag``
     - tag of the command
   * - 183
     - ``dir``
     - ``XM_XFER``: direction
   * - 182:159
     - ``offset``
     - ``XM_XFER``: byte offset in the command's host data
   * - 158:135
     - ``length``
     - ``XM_XFER``: host data bytes to move, at least 1
   * - 134:111
     - ``total_len``
     - ``XM_XFER``: the command's whole host data length
   * - 110:79
     - ``buf_addr``
     - ``XM_XFER``: buffer byte address of the first byte, any alignment
   * - 78:47
     - ``dw0``
     - ``XM_CPL``: CQE dword 0
   * - 46:15
     - ``dw1``
     - ``XM_CPL``: CQE dword 1
   * - 14:0
     - ``status``
     - ``XM_CPL``: CQE status

Fields not used by a kind are ignored.

Transfer done out
~~~~~~~~~~~~~~~~~

Each transfer request gets exactly one done on the done queue of its source
(``o_fw_done`` or ``o_be_done``). Dones of different tags may come in any
order.

A source may hold its done queue. The block owes a source one done for each
transfer request that it has taken from that source and whose done the
source has not yet taken. While it owes a source fewer than 256 dones
(NUM_TAG when that is smaller, so 64 in the reduced build), owed dones never
hold back that source's transfer and completion queue. Once it owes 256, it
takes at most six more transfer requests of that source until the source
takes a done, and the messages behind a request that waits wait with it.
Owed dones hold back nothing else. The other source's transfers are
admitted, moved and ended, and its dones are sent, whatever the held source
does.

.. list-table:: ``xfer_done_t`` (29 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 28:17
     - ``tag``
     - tag of the request
   * - 16:15
     - ``code``
     - result
   * - 14:0
     - ``status``
     - error status for ``XD_ERROR``, else 0

.. list-table:: Transfer done codes
   :header-rows: 1
   :widths: 15 85

   * - Code
     - Meaning
   * - ``XD_OK``
     - Every byte was moved and every write has its response (host B for
       B2H, buffer B for H2B). Host write responses are taken in issue order
       for each kind of write, so the done of a B2H transfer also waits for
       the B responses of every data write issued before its last.
   * - ``XD_ERROR``
     - The transfer stopped on an error, or the tag already had an error
       recorded. ``status`` holds the recorded status, which the CQE will
       carry. Bytes of the transfer's range may or may not have been written.
   * - ``XD_REJECT``
     - The request broke an admission rule (see `Transfers`_). Nothing moved
       and the command's state is unchanged.
   * - ``XD_ABORT``
     - The command's function is in controller reset or FLR. Bursts already
       issued were finished and nothing more moved.

Control requests and responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``ctl_req_t`` on ``i_fw_ctl`` (155 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 154:150
     - ``op``
     - operation (``ctl_op_e``)
   * - 149:144
     - ``func``
     - function
   * - 143:128
     - ``index``
     - queue, namespace, vector, opcode or event type, by operation
   * - 127:64
     - ``arg0``
     - first argument
   * - 63:0
     - ``arg1``
     - second argument

.. list-table:: ``ctl_rsp_t`` on ``o_fw_ctl_rsp`` (62 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 61:57
     - ``op``
     - echoed
   * - 56:51
     - ``func``
     - echoed
   * - 50:35
     - ``index``
     - echoed
   * - 34:32
     - ``rc``
     - result (``ctl_rc_e``)
   * - 31:0
     - ``data``
     - always 0

Every request gets exactly one response. Responses may return in a
different order from the requests. A request that waits for a drain (SQ
delete, FLR, abort) does not delay the acceptance or the response of later
requests. Bits of ``index``, ``arg0`` and ``arg1`` not named below are
ignored, and so is ``func`` for ``CTL_NS_FORMAT``, ``CTL_OPCODE_ATTR``,
``CTL_HOST_LIMITS`` and ``CTL_TICK``. Any other request naming a function
other than 0 with ``VIRT_EN`` = 0 is answered ``CR_INVALID``, and so is a
value outside the range given in the table. An op above 20 is answered
``CR_INVALID`` and has no effect. Requests for a function in
controller reset or FLR follow `Controller reset and FLR`_.

.. list-table:: Control operations
   :header-rows: 1
   :widths: 17 13 25 25 20

   * - Operation
     - Index
     - arg0
     - arg1
     - Results
   * - ``CTL_SQ_CREATE`` (0)
     - local QID
     - base address, 4 KB aligned
     - [11:0] entries minus one, [31:16] local CQID, [33:32] class
     - OK, INVALID
   * - ``CTL_CQ_CREATE`` (1)
     - local QID
     - base address, 4 KB aligned
     - [11:0] entries minus one, [25:16] local vector, [32] interrupts
       enabled
     - OK, INVALID
   * - ``CTL_SQ_DELETE`` (2)
     - local QID
     -
     -
     - OK after the drain, INVALID
   * - ``CTL_CQ_DELETE`` (3)
     - local QID
     -
     -
     - OK, INVALID
   * - ``CTL_FUNC_RES`` (4)
     -
     - [9:0] qbase, [26:16] qcount, [41:32] vbase, [58:48] vcount
     -
     - OK, INVALID
   * - ``CTL_TAG_PART`` (5)
     -
     - [12:0] reserved I/O tags, [28:16] cap on overflow tags
     -
     - OK, INVALID
   * - ``CTL_FETCH_WEIGHT`` (6)
     -
     - [15:0] fetch quantum in commands, at least 1
     -
     - OK, INVALID
   * - ``CTL_DMA_WEIGHT`` (7)
     -
     - [23:0] data quantum in bytes, at least 4096
     -
     - OK, INVALID
   * - ``CTL_ARB`` (8)
     -
     - [2:0] AB, [15:8] LPW, [23:16] MPW, [31:24] HPW
     -
     - OK
   * - ``CTL_FETCH_LIMIT`` (9)
     -
     - [5:0] fetch reads outstanding, 1 to 32
     -
     - OK, INVALID
   * - ``CTL_NS_FORMAT`` (10)
     - nsidx
     - NSZE in blocks
     - [0] valid, [1] 4 KB blocks (else 512 B), [3:2] PI type, [4] 8-byte
       metadata in extended LBA
     - OK, INVALID
   * - ``CTL_NS_ATTACH`` (11)
     - nsidx
     - [0] attached
     -
     - OK, INVALID
   * - ``CTL_OPCODE_ATTR`` (12)
     - [7:0] I/O opcode
     - [1:0] direction (``xdir_e``), [2] LBA based, [3] PI applies,
       [4] NSID broadcast allowed
     -
     - OK
   * - ``CTL_VEC_COAL`` (13)
     - local vector
     - [7:0] aggregation threshold minus one, [15:8] aggregation time in
       ticks, [16] coalescing disabled
     -
     - OK, INVALID
   * - ``CTL_ABORT`` (14)
     - local SQID
     - [15:0] CID
     -
     - ABORTED, NOT_FOUND, BUSY, INVALID
   * - ``CTL_FLR`` (15)
     -
     -
     -
     - OK when the FLR is done, BUSY
   * - ``CTL_SHN_STATUS`` (16)
     -
     - [1:0] SHST
     -
     - OK, INVALID
   * - ``CTL_EVT_REARM`` (17)
     - [2:0] event type
     -
     -
     - OK, INVALID
   * - ``CTL_HOST_LIMITS`` (18)
     -
     - [6:0] data read bursts outstanding (1 to 80), [31:16] data read
       bytes outstanding
     -
     - OK, INVALID
   * - ``CTL_TICK`` (19)
     -
     - [31:0] cycles per coalescing tick, at least 1
     -
     - OK, INVALID
   * - ``CTL_ADMIN_CREATE`` (20)
     -
     -
     -
     - INVALID (used only inside the block)

The operations have these further rules.

* ``CTL_SQ_CREATE`` is INVALID when the QID is 0 or above qcount, the SQ
  exists or is being deleted, the CQID is 0 or names a CQ that does not
  exist, fewer than two entries are given, or the base is not 4 KB aligned.
  The new SQ starts with tail, fetch position and head 0.
* ``CTL_CQ_CREATE`` is INVALID when the QID is 0 or above qcount, the CQ
  exists, the vector is not below vcount, fewer than two entries are given,
  or the base is not 4 KB aligned. The new CQ starts with head and tail 0
  and phase 1.
* ``CTL_SQ_DELETE`` is INVALID when the SQ does not exist or is already being
  deleted. It is answered once the drain under `Queue deletion`_ is done,
  which waits for CQEs parked on a full CQ, so the host must keep consuming
  that CQ.
* ``CTL_CQ_DELETE`` is INVALID when the CQ does not exist or an SQ is bound
  to it. Parked completions cannot exist then, so it is answered at once.
* ``CTL_FUNC_RES`` is INVALID when qcount or vcount is above 1,024, or
  qbase + qcount or vbase + vcount is above 1,024. Ranges of different
  functions must not overlap, and a function's ranges may be changed only
  while it has no I/O queues. The block does not check either rule.
* ``CTL_TAG_PART`` is INVALID when the sum of all functions' reserved tags
  would exceed the I/O tag pool (4,096 minus 6 per function, so 3,712 with
  64 functions and 4,090 with ``VIRT_EN`` = 0).
  The overflow pool is the I/O pool less every reservation. A function may
  hold its reserved tags plus at most the cap from the overflow pool. Its I/O
  commands count against its reservation first, and only those beyond it
  against the overflow pool, so a function without a reservation gets no I/O
  tag while the overflow pool is empty. New limits apply to later grants,
  and tags already held are kept.
* ``CTL_ARB`` uses the layout of the Set Features Arbitration command. Class
  weights are the fields plus one, and AB gives an Arbitration Burst of
  2^AB commands, where 7 means no limit.
* ``CTL_NS_FORMAT`` is INVALID when the nsidx is 256 or more, when the PI
  type is not 0 while bit 4 is clear, or when the PI type is not 0 with
  ``PI_EN`` = 0. Bit 4 with PI type 0 is 8 bytes of metadata without
  protection information, which travels with the data. ``CTL_NS_ATTACH`` is
  INVALID when the nsidx is 256 or more.
* ``CTL_VEC_COAL`` is INVALID when the vector is not below vcount.
* ``CTL_ABORT`` is described under `Abort`_. It is INVALID when the SQ does not
  exist. SQID 0 names the admin SQ.
* ``CTL_FLR`` is BUSY while an earlier FLR of the function has not sent its
  response. The earlier FLR counts as finished once its response leaves the
  reset manager, which can be some cycles before the response handshake
  (see `Ordering and collisions`_).
* ``CTL_SHN_STATUS`` sets CSTS.SHST. It is INVALID during an FLR.
* ``CTL_EVT_REARM`` is INVALID for type 7.
* ``CTL_HOST_LIMITS`` is INVALID when the burst count is 0 or above 80. The
  byte limit is counted in whole 32-byte beats, so it is rounded down to a
  multiple of 32, and each data read counts the beats of its burst. A data
  read is issued only when the data reads outstanding, its own included,
  stay within both limits. When no other data read is outstanding, the byte
  limit does not hold a read back.
* ``CTL_TICK`` starts a fresh tick at once.

Settings made by control requests (ranges, tag partition, weights,
arbitration, fetch limit, namespaces, opcode attributes, coalescing
settings, tick, host limits) are kept across controller reset and FLR and
return to the defaults below only at a hardware reset. A new setting applies
to commands parsed, grants made and transfers admitted after its response.
Reads of grants made before it may therefore exceed a lowered fetch limit,
and the host limits hold for every data read issued after it.

.. list-table:: Defaults after a hardware reset
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Default
   * - Queue and vector ranges
     - function 0 has qbase 0, qcount 1024, vbase 0, vcount 1024. Every other
       function has 0 for all four.
   * - Tag partition
     - no reservation, cap equal to the whole overflow pool
   * - Fetch weight, DMA weight
     - 1 command, 4,096 bytes
   * - Arbitration
     - AB 0, LPW = MPW = HPW = 0
   * - Fetch limit
     - 6 reads
   * - Namespaces
     - none valid, none attached
   * - Coalescing
     - threshold 0, time 0, coalescing enabled, for every vector
   * - Tick
     - 53,300 cycles (100 us)
   * - Host limits
     - 80 bursts, 24,576 bytes
   * - Events
     - every type armed for every function

.. list-table:: Opcode attributes after a hardware reset
   :header-rows: 1
   :widths: 15 30 15 15 15 10

   * - Opcode
     - Command
     - Direction
     - LBA based
     - PI applies
     - Broadcast
   * - 0x00
     - Flush
     - none
     - no
     - no
     - yes
   * - 0x01
     - Write
     - H2B
     - yes
     - yes
     - no
   * - 0x02
     - Read
     - B2H
     - yes
     - yes
     - no
   * - 0x04
     - Write Uncorrectable
     - none
     - yes
     - no
     - no
   * - 0x05
     - Compare
     - H2B
     - yes
     - yes
     - no
   * - 0x08
     - Write Zeroes
     - none
     - yes
     - no
     - no
   * - 0x09
     - Dataset Management
     - H2B
     - no
     - no
     - yes
   * - 0x0D
     - Reservation Register
     - H2B
     - no
     - no
     - no
   * - 0x0E
     - Reservation Report
     - B2H
     - no
     - no
     - no
   * - 0x11
     - Reservation Acquire
     - H2B
     - no
     - no
     - no
   * - 0x15
     - Reservation Release
     - H2B
     - no
     - no
     - no
   * - any other
     -
     - ``XDIR_REQ``
     - no
     - no
     - no

Events
~~~~~~

.. list-table:: ``evt_t`` on ``o_fw_evt`` (41 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 40:38
     - ``etype``
     - event type
   * - 37:32
     - ``func``
     - function
   * - 31:0
     - ``info``
     - by type, below

.. list-table:: Event types
   :header-rows: 1
   :widths: 22 38 40

   * - Type
     - Raised when
     - ``info``
   * - ``EVT_SQ_DB_INVALID``
     - an SQ tail doorbell fails a check
     - [11:0] local QID, [13:12] reason, [31:16] value written
   * - ``EVT_CQ_DB_INVALID``
     - a CQ head doorbell fails a check
     - same layout
   * - ``EVT_CC_CHANGE``
     - enable done (RDY set), EN cleared, or SHN changed while RDY is 1
     - CC value after the change
   * - ``EVT_STRAY_CPL``
     - a completion is dropped (see `Completions`_)
     - [11:0] tag, [12] source (0 back end, 1 firmware), [13] reason (0 tag
       not dispatched to the source, 1 second completion)
   * - ``EVT_MSIX_ERROR``
     - an MSI-X write got an error response
     - [9:0] local vector
   * - ``EVT_FATAL``
     - CSTS.CFS was set
     - [3:0] cause (1 SQE fetch read error, 2 CQE write error, 3 enable
       refused), [27:16] local QID of the SQ whose fetch read failed (cause
       1) or of the CQ whose CQE write failed (cause 2), 0 for cause 3,
       other bits 0
   * - ``EVT_RESET_DONE``
     - a controller reset finished
     - 0

For ``EVT_STRAY_CPL`` the function is the one whose command holds the tag, or
0 when the tag holds no command.

Events are limited to one pending per function and type. After an event of
type t for function f is sent, that type is disarmed for f until firmware
sends ``CTL_EVT_REARM``. While it is disarmed, a new event of an error type
(``EVT_SQ_DB_INVALID``, ``EVT_CQ_DB_INVALID``, ``EVT_STRAY_CPL``,
``EVT_MSIX_ERROR``, ``EVT_FATAL``) is discarded. A new ``EVT_CC_CHANGE`` or
``EVT_RESET_DONE`` is kept instead, a later one replacing an earlier one,
and is sent right after the rearm, so firmware always learns the latest CC
state. A rearm with nothing kept only arms the type.

An event waits for firmware without holding back any other port. If
firmware rearms a type before it has taken the event of that type, the next
event of the type is merged into the waiting one. An error type is then
discarded, and ``EVT_CC_CHANGE`` or ``EVT_RESET_DONE`` replaces the waiting
event's info.

Commands
--------

Command checks
~~~~~~~~~~~~~~

Every fetched SQE receives a tag and passes these checks in order. The first
failing check decides the outcome. A command that fails a check is completed
by the hardware with the status shown (DW0 and DW1 zero) and is never sent to
firmware or the back end.

.. list-table::
   :header-rows: 1
   :widths: 5 43 30 22

   * - Step
     - Check
     - Outcome
     - Applies to
   * - 1
     - function in controller reset or FLR
     - SQE dropped, no CQE
     - all
   * - 2
     - SQ being deleted
     - Command Aborted due to SQ Deletion (0/08h)
     - all
   * - 3
     - abort table holds (function, SQID, CID)
     - Command Abort Requested (0/07h)
     - all
   * - 4
     - PSDT not supported
     - Invalid Field in Command (0/02h)
     - all
   * - 5
     - namespace not valid or not attached to the function
     - Invalid Namespace or Format (0/0Bh)
     - I/O
   * - 6
     - SLBA + NLB + 1 above NSZE
     - LBA Out of Range (0/80h)
     - I/O, LBA based
   * - 7
     - host data length above 2 MB
     - Invalid Field in Command (0/02h)
     - I/O, LBA based
   * - 8
     - PRP1 bits 1:0 not zero
     - PRP Offset Invalid (0/13h)
     - I/O with PSDT 00b and a direction other than none

PSDT 00b (PRP) is always supported. PSDT 01b (SGL) is supported for I/O
commands when ``SGL_EN`` is 1. PSDT 10b and 11b are never supported, and
admin commands accept only 00b.

The namespace check passes when NSID is between 1 and 256 and that namespace
is valid and attached to the function. NSID FFFFFFFFh also passes for an
opcode marked broadcast allowed that is not LBA based, and then ``nsidx`` is
0. Every other NSID fails, including 0.

Admin commands pass steps 1 to 4 only, and firmware makes every other check.
Opcodes are never decoded beyond the attribute table, so an unknown I/O
opcode goes to the back end, which is expected to answer Invalid Command
Opcode.

Host data length
~~~~~~~~~~~~~~~~

The host data length is the number of bytes the command moves to or from
host memory, metadata included. For an LBA-based I/O command it is fixed at
parse. It is 0 when the opcode's direction is none, and otherwise (NLB + 1)
times the host block size, where NLB is CDW12 bits 15:0.

The host block size is 512 or 4,096 bytes, plus 8 when the namespace has
8-byte extended-LBA metadata, unless PI applies and PRACT (CDW12 bit 29) is
set, in which case the hardware inserts and strips the 8 bytes and the host
sees none. PI applies when the namespace's PI type is not 0 and the opcode is
marked PI applies, and ``be_cmd.pi_en`` reports it.

For an admin command, or an I/O command that is not LBA based, the length and
direction are not known at parse. They are taken from the first admitted
transfer request of the command (``total_len`` and ``dir``), and every later
request of the command must give the same values. Such a command with
direction none in the attribute table can have no transfer.

Transfers
~~~~~~~~~

A transfer request names a tag, a direction, a byte range of the command's
host data (``offset``, ``length``) and the buffer address of its first byte.
The block admits it only when all of these hold:

#. The tag holds a command dispatched to this source (admin commands to
   firmware, I/O commands to the back end) whose completion has not been
   received.
#. No other transfer of the tag is active (admitted and not yet done).
#. ``length`` is at least 1 and ``offset + length`` is at most the host data
   length.
#. ``total_len`` equals the host data length. When the length is not yet
   fixed, ``total_len`` must be between 1 and 2 MB, and it fixes the length.
#. ``dir`` equals the opcode's direction. For ``XDIR_REQ`` and admin
   commands it equals the direction fixed by the first admitted transfer, or
   fixes it.
#. When PI applies, ``offset`` and ``length`` are whole host blocks.

A request that fails any rule gets ``XD_REJECT``. A request for a tag whose
function is in controller reset or FLR gets ``XD_ABORT`` instead, and a
request for a tag with an error status already recorded gets ``XD_ERROR``
with that status, without moving data, when it passes the rules.

An admitted transfer moves host data bytes ``offset`` to
``offset + length - 1``. For H2B, host byte ``offset + j`` lands at buffer
address ``buf_addr + j``. For B2H, buffer byte ``buf_addr + j`` goes to host
byte ``offset + j``. When PI applies with PRACT set, the buffer side holds 8
more bytes per block. With B the block size (512 or 4,096), host byte
``offset + k * B + r`` (r below B) then sits at buffer address
``buf_addr + k * (B + 8) + r``, and the PI of that block at
``buf_addr + k * (B + 8) + B``. No buffer byte outside the transfer's range
is written, and the buffer range must not wrap past 2^32.

Host addresses come from the data pointer as the NVMe base specification
defines, with the page size from CC.MPS and the host data length of the
command. For PRP this means PRP1 covers the first part of a page, PRP2 is a
second page address when the data ends within that page, and a list pointer
otherwise, with the last entry of a full list page pointing to the next
list page. PRP2 as a list pointer may have any 8-byte aligned offset, and it
is the only list pointer that may. The pointer to the next list page and
every PRP entry used as a page address, other than PRP1, must have a zero
page offset. Host bytes outside the command's host data are never written. An
enable with CC.MPS of 5 to 15 is refused, so the page size is always 4 KB to
64 KB. The PRP engine itself would treat an MPS above 4 as 4.

SGL support covers the Data Block, Bit Bucket, Segment and Last Segment
descriptors with the address subtype. Data blocks have any byte alignment and
length, and SGL segments must be 8-byte aligned. Bit bucket bytes of a B2H
transfer are read from the buffer and not written to the host. The engine
reads a segment when the walk needs a descriptor of it that has not been
read. The read starts at that descriptor and holds 16 descriptors, or the
rest of the segment as its Segment or Last Segment descriptor states when
fewer are left, as one burst or as two where it crosses a 512-byte boundary.
Descriptors beyond the host data length can be read this way and are never
used. A walk that sees 16 successive Segment or Last
Segment descriptors without a Data Block of nonzero length between them
fails with Invalid SGL Segment Descriptor. Zero-length data blocks and bit
buckets do not count as data for this rule. A walk of a function that enters
controller reset or FLR ends with Data Transfer Error, and its transfer ends
with ``XD_ABORT``.

The walk checks each descriptor when it reaches it, in list order, and the
first failing descriptor decides the status given under `Transfer errors`_.
A descriptor is reached when the bytes described before it end before the
end of the transfer, so a descriptor past the host data length is never
checked, even when it was read ahead. Within one descriptor the type and
subtype are checked first, so a Segment descriptor of an unsupported subtype
gives SGL Descriptor Type Invalid. The rules for Segment descriptors in the
table apply to Last Segment descriptors as well. The count of 16 includes
SGL1 when it is a Segment or Last Segment descriptor. The SGL ends after the
last descriptor of a last segment, after the last descriptor of any segment
when that is not a Segment or Last Segment descriptor, and after SGL1 when it
is a Data Block or Bit Bucket. A host read error in any beat of either
burst of a list read fails the walk with Data Transfer Error at the first
descriptor of that read. That descriptor is always reached, because the read
is made for it, so the command fails also when the failing beat holds only
descriptors read ahead that the walk would never have used.

Data moves in chunks of at most 4 KB of host data. A chunk of a PI transfer
holds whole blocks, and exactly one block when a block with its PI exceeds 4
KB. A chunk of an SGL transfer is also ended by the SGL engine once it holds
16 host bursts, and the rest of it follows as the transfer's next chunk. The
engine counts bursts as it walks the pieces of the chunk, a piece being the
part of one data block or bit bucket that falls in the chunk. A data block
piece counts one burst for every 512-byte block of host address it touches.
A bit bucket piece moves no host data but counts as one burst for every 512
bytes of its length or part of them. Until the count reaches 9, a piece is
shortened where it would take the count past 9. From then on, the chunk ends
at the next multiple of 8 bytes of the command's host data, which takes at
most 7 more bursts. A chunk cut this way therefore holds at most 16 bursts
and ends on an 8-byte boundary of the host data, so a PI block that it splits
is split between qwords.

Each direction shares the data path among functions by deficit round robin
in bytes, with each function's quantum set by ``CTL_DMA_WEIGHT``. A chunk is
charged its bytes, and every host burst in it is charged at least 256 bytes.
Bit bucket bytes are charged as bytes only. A chunk's bytes are charged when
it is cut, and the part for bursts under 256 bytes when it has been split into
bursts after its translation. A function's charge can therefore trail its
chunks by up to 4,080 bytes for every chunk it has in translation, which is
at most one for each of its transfers and 16 for each direction.

With a chunk also ending after 16 host bursts, the shares of functions with
very different layouts follow from the charge. A function whose SGL has
one-byte data blocks at scattered addresses gets chunks of 16 one-byte
bursts, charged 4,096 bytes for 16 bytes of host data. A function reading
whole 4 KB pages through PRPs gets chunks of 4,096 bytes in 8 bursts, also
charged 4,096 bytes. At equal weight, while both have chunks waiting, the
PRP function therefore moves 256 times the host data of the SGL function and
8 of every 9 host data beats. Apart from the trail above, the charges of two
such functions differ by at most one quantum and one chunk (8,192 bytes at
the default weight), and a function with no chunk waiting, such as the SGL
function while its descriptor reads are outstanding, gives up its turn. Over
any window in which the PRP function has chunks waiting, it moves at least
256 times the host data bytes of the SGL function, less 8,192 bytes and less
4,080 bytes for every chunk that the SGL function has in translation at the
end of the window.

When a transfer's data has been written (host B responses for B2H, buffer B
responses for H2B), the done is sent. After an error, the remaining chunks of
the transfer are skipped and the done is sent once every burst already
issued has its response.

Transfer errors
~~~~~~~~~~~~~~~

These errors are found while a transfer runs. A transfer that meets one
ends with ``XD_ERROR`` and its status. The status of the first transfer of
a tag that ends with an error is recorded as the tag's hardware status, and
the command's CQE carries it.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cause
     - Status
   * - host read response error on a data or list read, host write response
       error on a data write
     - Data Transfer Error (0/04h)
   * - buffer read or write response error
     - Internal Error (0/06h)
   * - PRP2 list pointer not 8-byte aligned, or a PRP entry other than PRP1
       or a pointer to the next list page with a nonzero page offset, found
       when the walk reaches it
     - PRP Offset Invalid (0/13h)
   * - SGL descriptor of an unsupported type or subtype, or a Bit Bucket in
       an H2B transfer
     - SGL Descriptor Type Invalid (0/11h)
   * - SGL Segment or Last Segment descriptor that is not last in its
       segment, Segment or Last Segment in a last segment, segment length not a multiple of 16
       or zero, segment address not 8-byte aligned, or 16 successive segment
       descriptors without data
     - Invalid SGL Segment Descriptor (0/0Dh)
   * - SGL that ends before the host data length
     - Data SGL Length Invalid (0/0Fh)
   * - guard check failed
     - End-to-end Guard Check Error (2/82h)
   * - application tag check failed
     - End-to-end Application Tag Check Error (2/83h)
   * - reference tag check failed
     - End-to-end Reference Tag Check Error (2/84h)

When a transfer meets more than one error, the status recorded is that of
the error that comes first in the command's host data, whatever its kind.
Every byte ahead of the first error is always moved and checked, while the
chunks after it are skipped, so a later error may or may not be met. Each
error has a position, counted in bytes of the host data:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Error
     - Position
   * - read error response on a host data read (H2B) or a buffer read (B2H)
     - first byte of the transfer carried by the first beat with the error
       response. A buffer beat that holds only PI counts at the last data
       byte of its block.
   * - list read error, PRP or SGL error
     - first byte that the walk cannot translate
   * - PI check error
     - last byte of the block in host data, which is the last byte of its PI
       with PRACT clear and the last data byte of the block with PRACT set
   * - write error response on a host write (B2H) or a buffer write (H2B)
     - first byte of the transfer in the burst

A read, list or write error wins over a PI check error at the same position.
Within one block the guard comes first (see `Protection information`_). A
write error response applies to its whole burst, so when another error lies
in the bytes of that burst or in the 128 bytes after it, which of the two is
recorded is free.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

PI applies to namespaces with 8 bytes of extended-LBA metadata and PI types 1
to 3, for opcodes marked PI applies. The PI is the last 8 bytes of each block:
the guard (T10 CRC-16, polynomial 0x8BB7, initial value 0, over the block's
data), the application tag and the reference tag, each big-endian. PRACT,
PRCHK (CDW12 bits 28:26), ILBRT (CDW14), LBAT and LBATM (CDW15) come from the
SQE.

With PRACT set, H2B inserts PI after each block (guard computed, application
tag LBAT, reference tag ILBRT plus the block index for types 1 and 2, ILBRT
for type 3), and B2H checks the PI by PRCHK and then strips it. With PRACT
clear, PI travels with the data in both directions and is checked by PRCHK.
The block index is counted from the start of the command's host data. Checks
follow the NVMe base specification, including the escape values (application
tag FFFFh, and for type 3 the reference tag FFFFFFFFh as well). Apart from
that escape, the reference tag of a type 3 block is not compared. For each
chunk the first error in data order is reported, so an earlier block wins
over a later one, and within one block the guard comes before the
application tag and the application tag before the reference tag.

Completions
~~~~~~~~~~~

Firmware completes admin commands and the back end completes I/O commands by
sending an ``XM_CPL`` message with the tag, DW0, DW1 and status. A completion
is dropped, and ``EVT_STRAY_CPL`` raised, when the tag holds no command
dispatched to that source, or when a completion for the tag was already
received. A source must not send anything for a tag after its completion,
because the tag may be reused at once for a new command.

A completion received while a transfer of the tag is active is held until
that transfer's done, then goes on. The CQE carries the hardware-recorded
status when there is one, and otherwise the status of the completion
message. DW0 and DW1 always come from the message.

Every fetched SQE yields exactly one CQE, on the CQ bound to its SQ, except
an SQE dropped at step 1 of the command checks and a command whose function
enters controller reset or FLR before its CQE write is issued. The CQE is
written in the slot at the CQ tail.

.. list-table:: CQE
   :header-rows: 1
   :widths: 12 20 68

   * - Dword
     - Bits
     - Contents
   * - 0
     - 31:0
     - DW0
   * - 1
     - 31:0
     - DW1
   * - 2
     - 15:0
     - SQHD, the SQ head when the CQE is built
   * - 2
     - 31:16
     - SQID, the local SQID of the command
   * - 3
     - 15:0
     - CID of the command
   * - 3
     - 16
     - phase tag, 1 on the first pass through the CQ and inverted on each
       wrap
   * - 3
     - 31:17
     - status

SQHD is the number of SQEs fetched from the SQ, modulo its size, at the time
the CQE is built. It lies in the circular range from the command's own SQ
position plus one to the SQ tail, and the SQHD values of one SQ never move
backwards.

A CQ is full when tail + 1 equals head modulo its size. A completion for a
full CQ, or for a CQ that already has parked completions, waits in that CQ's
park list. A CQ head doorbell that frees slots writes parked completions in
the order they arrived. A full CQ holds back only its own completions.

The CQE is written as one burst of one beat with a 16-byte strobe. The tag is
released, and the interrupt unit told, when the CQE's B response returns.

Interrupts
~~~~~~~~~~

Each CQ created with interrupts enabled counts its posted CQEs against its
vector. A vector fires:

* at once for a CQE of an admin CQ, and for a CQE of a vector with
  coalescing disabled,
* at once when its aggregation time is 0,
* when its count since the last firing reaches the aggregation threshold
  plus one,
* when its aggregation time has run out since the first CQE counted after
  the last firing. The time runs out no earlier than (time - 1) ticks and no
  later than time ticks plus 2,048 cycles after that CQE.

A ``CTL_VEC_COAL`` request takes effect between its request and its
response, and a CQE posted in that interval is counted under either setting.
A timer already running keeps the cycle of its first CQE and runs out
against the new setting. A timer that has run out under the new setting by
the response, or whose vector now has coalescing disabled or aggregation
time 0, runs out no later than 2,048 cycles after the response, unless a CQE
fires the vector first.

Firing clears the vector's count and timer. A vector that fires while
unmasked owes one MSI-X write: 4 bytes of the entry's Message Data to the
entry's address, one beat, with ``o_host_awuser`` the function. A vector is
masked when its entry's mask bit is 1, when ``i_func_mask`` of its function
is 1, or when ``i_msix_en`` of its function is 0. A vector that fires while
masked sets its PBA bit instead. When a vector with its PBA bit set becomes
unmasked, one MSI-X write is owed and the bit cleared. Unmasking by a table
write takes effect at once, and a table write that unmasks an entry and
writes its Message Data in the same access sends the new data. Unmasking by
the configuration levels takes effect within 2,048 cycles. The MSI-X write
of a firing on the aggregation time has its AW handshake at most 64 cycles
after the latest time given above. No cycle bound is given from any other
firing to its MSI-X write.

An owed write that has not entered the host port's AW register by the cycle
in which its vector becomes masked, by a table write that sets the mask bit,
by ``i_func_mask`` or by ``i_msix_en``, is not issued and sets the PBA bit
instead, as PCIe forbids a message while masked. The bit is set when the
interrupt unit next handles the vector or the withdrawn write, which can be
some cycles after the mask, and several such writes of one vector set the
one bit. In an FLR, an owed write of the function that has not entered the
AW register when the clear at the end of the drain reaches its vector is
dropped and sets no PBA bit. Owed writes are sent in turn over the vectors
that owe them, starting after the vector sent last, so writes of different
vectors need not keep the order of their firings.

When ``i_func_mask`` or ``i_msix_en`` masks a function, every write the
function owes is withdrawn in this way, even if the mask lasts one cycle and
ends before the interrupt unit reaches the vector. Several masks before the
vector is reached still leave the one bit, so the unmask that follows owes
one write for the vector. A PBA read whose AR handshake is 2,064 cycles or
more after the first cycle of the mask, with the mask held since, shows the
bit. If the mask has ended by the time the vector is reached, the bit is set
and cleared at once by the unmask, so a PBA read need not show it. At the
host master, an MSI-X write of the function has its AW handshake after the
first cycle of the mask only if it had entered the AW register by that
cycle. The AW register, with its skid entry, holds at most two writes of
any kind.

The 2,048-cycle, 2,064-cycle and 64-cycle bounds hold only while MSI-X
writes are not held off at the host port. They do not apply to an interval,
from a CQE or an unmask to the AW handshake of the MSI-X write that follows
it, or from a mask to a PBA read, that contains a cycle in which any of the
following is true:

* 60 or more host writes are outstanding, or 11 or more MSI-X writes,
* ``o_host_awvalid`` is high and ``i_host_awready`` is low,
* a host write whose AW handshake has taken place still has W beats to
  send.

Here a write is outstanding from its AW handshake until it and every earlier
write of the same kind (data, CQE or MSI-X) have had their B handshake,
because the host port frees write slots in that order. The block holds 64
host write slots, of which MSI-X writes may take 16, and the interrupt unit
tracks at most 16 MSI-X writes from the host port's AW register to their
responses. The limits above leave room for the writes that hold a slot or
a place in the interrupt unit without being outstanding. An MSI-X AW does
not wait for the W beat of an earlier MSI-X write, and W beats leave the
host port in AW order, so at the port an MSI-X AW can come before the W
beats of up to 15 earlier MSI-X writes.

CQE events, the coalescing sweep and MSI-X table writes wait only while 255
MSI-X writes are owed over all vectors, counting those being decided. While
they wait no coalescing timer fires. CQE posting stops once the CQE writes in
flight fill the completion engine's queues, because the response of a CQE
write is taken only with room for its event.

The interrupt unit checks the vector of each posted CQE against the current
vector range of its function. A CQE whose vector lies outside that range
raises no MSI-X write and sets no PBA bit, which is always the case for the
admin CQ of a function without vectors.

With aggregation time 0 or coalescing disabled, and the vector unmasked,
there is exactly one MSI-X write per CQE posted to a CQ with interrupts
enabled. An MSI-X write that gets an error response is not
retried and raises ``EVT_MSIX_ERROR``.

Host errors
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Error response on
     - Result
   * - SQE fetch read
     - The SQEs of that read are dropped without CQE. CSTS.CFS of the
       function is set, ``EVT_FATAL`` (cause 1, with the SQ's local QID) is
       raised, and no further SQE read is issued for the function until a
       controller reset or FLR. Until the failed read is handled, after
       every SQE read issued before it, at most the function's fetch limit
       less one further reads can still be issued. SQEs of reads that return
       without error are processed.
   * - PRP or SGL list read, data read or data write
     - command status Data Transfer Error, see `Transfer errors`_
   * - CQE write
     - The CQE counts as posted without an interrupt and the tag is
       released. CSTS.CFS is set and ``EVT_FATAL`` (cause 2, with the CQ's
       local QID) is raised. The CQ goes on taking CQEs.
   * - MSI-X write
     - ``EVT_MSIX_ERROR``. The firing is lost, and no PBA bit is set.

CSTS.CFS stays set until the end of the next controller reset or FLR. An
error of one function never sets CSTS.CFS of another, and only the
command, queue or vector named above is affected.

Arbitration and credits
~~~~~~~~~~~~~~~~~~~~~~~

Fetch is granted in two levels.

Across functions the arbiter runs deficit round robin in commands. Each
function keeps a deficit in SQEs, and every SQE fetched, admin or I/O, is
charged to its function. A grant is charged its full size when it is made.
The SQEs it did not fetch, as the fetch engine reports them, are handed back
at the next refill, so until then every grant counts its full size. This
holds also for a grant that fetches nothing, such as one whose SQ was
deleted before the grant was issued or one of a function whose SQE fetch
read failed. Only a function with a positive deficit is granted, and among
those that hold credits for a grant the one granted least recently goes
first. A grant may take the deficit below zero, by at most 7 SQEs.

When no function that holds credits has a positive deficit and no grant is
in service (made and not yet reported by the fetch engine), every deficit is
refilled. The SQEs handed back are added first. Then a deficit of zero or
less gets the fetch weight added and is raised to at least 1, and a positive
deficit is kept, lowered to the fetch weight if it is above it. While no
function holds credits, as while the command queue of the back end is full,
a backlogged function with a positive deficit also holds off the refill,
because such a stall holds it back as well as the others. A function that
goes idle keeps its deficit and takes part in every refill, so it comes back
with what it had after the last refill and never with a fresh weight of its
own. With every function backlogged and none short of credits, each gets
SQEs in proportion to its weight when the weight is at least its grant size.
A function whose weight is below its grant size gets one grant in each
refill. The limit of 32 SQE reads for all functions together is not a credit
of any one function, so when it paces the grants they still follow the fetch
weights.

While a function is backlogged (an SQ of it has entries not yet fetched)
and holds credits for a grant, the other functions together are granted at
most the sum over them of (fetch weight + 7) SQEs before its next grant. An
SQE counts as granted when its grant fetches it, and the same sum also
bounds the number of grants to the other functions, those that fetch
nothing included. The bound holds while the fetch weights stay unchanged. A
cycle in which no function holds credits for a grant, as while all 32 SQE
reads are out, does not end the wait.

Within a function, CC.AMS selects the NVMe arbitration. The admin SQ is
always served first. With round robin, the I/O SQs that have entries are
served in turn. With weighted round robin with urgent, urgent SQs are served
next in strict priority, and then the high, medium and low classes in
proportion to HPW + 1, MPW + 1 and LPW + 1. Within a class the SQs are served
in turn, in the order they became ready. Each turn of an SQ fetches at most
the Arbitration Burst, and at most 8 SQEs in one read, and a read never
passes the SQ's wrap point or an 8-entry boundary of the queue. Admin SQEs
are fetched one per read.

A function is granted only when it holds credits for the whole grant: free
tags, a free fetch read under its fetch limit, and space in the command queue
its SQEs go to. A function whose credits run out waits without holding back
any other function. These limits are visible at the ports:

* A function never has more than 6 admin commands, nor more than its
  reserved tags plus its overflow cap in I/O commands, between fetch and
  tag release.
* A function never has more SQE reads outstanding on the host port than its
  fetch limit, and all functions together at most 32.

Abort
~~~~~

``CTL_ABORT`` installs an abort entry (function, SQID, CID) in a table of 16.
The entry records the SQ tail at install. When an SQE that matches the entry
reaches step 3 of the command checks, the command completes with Command
Abort Requested, the entry retires, and the request is answered
``CR_ABORTED``. When the SQ's fetch position passes the recorded tail
without a match, or nothing is left to fetch at install, the entry retires
and the request is answered ``CR_NOT_FOUND``. Entries of an SQ being deleted
or a function entering controller reset or FLR retire with
``CR_NOT_FOUND``. With the table full the request is answered ``CR_BUSY`` at
once. A command already dispatched is not affected, and firmware must ask
the back end about it. A command counts as dispatched once it has passed the
command checks, even while it still waits in the command queue to the back
end or firmware. The admin SQ is fetched from its own 6 tags, so an Abort
reaches firmware while every I/O tag of the function is held.

The response to ``CTL_ABORT`` echoes only the function and SQID, so
firmware keeps at most one abort outstanding for each SQ. The table holds
16 entries in all, and a request is answered ``CR_BUSY`` only while 16
earlier ones are unanswered.

Queue deletion
~~~~~~~~~~~~~~

``CTL_SQ_DELETE`` stops new grants of the SQ at once, and the reads of grants
already made are still issued. SQEs already fetched that have not passed the
command checks complete with Command Aborted due to SQ Deletion, and commands
already dispatched complete through firmware or the back end as usual. SQEs
not fetched by then are not fetched later and get no CQE. When every fetched
command of the SQ has its CQE the SQ is removed and the request is answered,
and the QID can be created again by the next request. The CQ stays, and
``CTL_CQ_DELETE`` can remove it once no SQ is bound.

A delete whose function enters controller reset or FLR is answered
``CR_OK`` only after the drain has ended.

Host and buffer AXI rules
-------------------------

These hold at every cycle and can be checked by a monitor.

* Every burst is INCR with 32-byte beats, and its beat count is that of the
  32-byte aligned range holding its bytes. Its AxADDR is the address of its
  first byte or that address rounded down to 32 bytes, which is free, and
  the write strobes mark the bytes.
* A host burst is at most 512 bytes and never crosses a 512-byte boundary,
  so it never crosses 4 KB. A buffer burst never crosses 4 KB.
* No two reads outstanding on one port share an ID, nor do two writes.
  Responses may return in any order between IDs, and read data of different
  IDs may interleave.
* Read data is handed to each client (SQE fetch, PRP and SGL lists, data) in
  the order of its reads, so a read that returns late holds back the later
  reads of that client for every function.
* W beats follow the order of the AW requests, and each burst has exactly
  AWLEN + 1 beats with WLAST on the last.
* Write strobes are set for exactly the bytes the block writes.
* ``o_host_rready``, ``o_host_bready``, ``o_buf_rready`` and
  ``o_buf_bready`` are high in every cycle outside reset, because every read
  and write has its slot and data space reserved when it is issued. The block
  never back-pressures R or B.
* ``o_host_aruser`` and ``o_host_awuser`` carry the function whose queue,
  command or vector the access serves.
* At most 128 host reads are outstanding: at most 32 SQE fetch reads, 16 list
  reads (at most 4 for one function), and the data read limit (80 bursts
  and 24 KB by default). At most 64 host writes are outstanding.
* An SQE fetch reads 64 bytes per SQE at SQ base + 64 x position. A CQE
  write is one beat at CQ base + 16 x tail. An MSI-X write is one beat with
  a 4-byte strobe.
* An MSI-X write's AW is issued only after the B response of every CQE it
  signals, and a CQE's AW only after the B responses of every data write of
  its command (host B for B2H, buffer B for H2B).

Resets
------

Hardware reset
~~~~~~~~~~~~~~

From the first rising edge at which ``i_rst_n`` is sampled low until the
first edge at which it is sampled high, every valid and ready output of the
block is low and every input is ignored. The payload outputs carry no
meaning. The models at the other side of each port must be reset with the
block, so no response to a request made before the reset arrives after it.

In the first cycle after the reset ends, ``o_bar_awready``,
``o_bar_wready``, ``o_bar_arready``, ``o_fw_ctl_ready``, ``o_fw_xfer_ready``,
``o_be_xfer_ready``, ``o_host_bready``, ``o_host_rready``, ``o_buf_bready``
and ``o_buf_rready`` are high, so a transfer offered in that cycle is
accepted in it. Every other output stays low until an input calls for it.
Every function is disabled with CC, CSTS, AQA, ASQ and ACQ at 0, no queue
exists, no tag is held, every control setting has its default, every MSI-X
mask bit is 1, the PBA is clear and every event type is armed.

Controller reset and FLR
~~~~~~~~~~~~~~~~~~~~~~~~

A controller reset of function f starts when a CC write clears CC.EN, at most
8 cycles after the later of its AW and W handshakes when no other function
clears CC.EN in the same cycles, and 8 cycles later for each other function
whose controller reset started in the 8 cycles before. An FLR of f starts
when its ``CTL_FLR`` reaches the reset manager, at most 8 cycles after the
control port accepts it, and 2 cycles after it when the control port holds no
other request. Both run the same drain, and every other function keeps
running throughout, unaffected.

.. list-table:: During the drain of function f
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Behaviour
   * - BAR0
     - Doorbells of f are ignored without events. In a controller reset, a CC
       write to f is ignored and every other access behaves as usual, with
       CSTS.RDY still reading its old value. In an FLR, reads of f's window
       return zero and writes are discarded, from the start until the
       response to ``CTL_FLR``.
   * - Host master
     - No SQE fetch read for f is requested after the start, and SQEs of f
       that arrive are dropped without CQE. Host reads of f of every client
       (SQE fetch, list and data) still queued at the start are dropped,
       except reads already in the host port's AR register, so at most 2
       host reads of f have their AR handshake after the start. A dropped
       list or data read fails its walk or transfer, which ends with
       ``XD_ABORT`` like every transfer of f. Data and CQE writes of f
       still queued at the start, or reaching the host port after it, are
       dropped with no AW and no W beats, except writes already in the host
       port's AW register. Because that register holds 2 writes, at most 2
       data or CQE writes of f have their AW handshake after the start. A
       dropped CQE is discarded like the other completions of f. A CQE
       write issued before the start may be followed by its MSI-X write.
       MSI-X writes of f are still sent, because a timer of f may fire
       during the drain. In an FLR, those dropped at the clear (see
       `Interrupts`_) are the exception. Host reads and writes of f already
       issued complete, and the transfers of f then stop.
   * - Admin command out
     - Exactly one ``CM_FLUSH`` marker for f, after every admin command of
       f sent before the start. It is sent even when no command of f was.
   * - Back-end command out
     - Exactly one ``CM_FLUSH`` marker for f, after every I/O command of f
       sent before the start. It is sent even when no command of f was.
   * - Transfer and completion in
     - Firmware and the back end must send a completion for every tag of f
       they hold, before or after the marker. These completions are accepted
       and discarded with no CQE and no interrupt, and so are completions
       of f that were held or parked. A transfer request for a tag of f gets
       ``XD_ABORT``.
   * - Transfer done out
     - Every queued transfer of f gets ``XD_ABORT``. An active one gets
       ``XD_ABORT`` once its issued bursts have their responses, even when
       every byte was moved.
   * - Control
     - Creates, deletes and aborts for f accepted after the start are
       answered ``CR_INVALID``, except deletes already in progress, which
       complete with ``CR_OK`` after the end. Aborts of f accepted before
       the start and not yet answered retire with ``CR_NOT_FOUND``, whether
       or not their entry was installed. For an abort accepted within 8
       cycles before the start, or accepted before it behind other abort
       requests not yet answered, ``CR_INVALID`` or ``CR_NOT_FOUND`` is
       free.
       Other settings for f are applied as usual. A second ``CTL_FLR`` for f
       is answered ``CR_BUSY``.
   * - Events
     - A controller reset raises ``EVT_CC_CHANGE`` at its start. An FLR
       raises none.

The drain ends once every parked completion of f is released, f holds no
tag, no transfer of f is queued or active, no host read or write of f is
outstanding, and every BAR access of f taken before the start has been
handled. The drain cannot end while firmware or the back end holds a tag
of f. At the end every SQ and CQ of f, admin queues included, is removed, and
the coalescing count and timer of every vector of f are cleared. A timer
that runs out during the drain may fire, and every MSI-X write of f has its
response before the end. After the end a vector of f fires only for CQEs
posted after the end on a CQ bound to it, or, after a controller reset,
through a PBA bit that the reset kept.

A BAR access of f whose handshake comes before the start of a controller
reset or FLR of f is handled as before the start, however long it then waits
in the block (for a write, the handshake is the later of AW and W). A read
returns the values from before the start. A write takes effect before the
start, including MSI-X table writes and CC writes, and the reset then acts on
it as below. Because a full B or R queue stops the handling of every later
access, a host that holds ``i_bar_bready`` or ``i_bar_rready`` low delays the
end, and with it ``EVT_RESET_DONE`` or the response to ``CTL_FLR``, until it
accepts the responses queued ahead.

.. list-table:: At the end of the drain
   :header-rows: 1
   :widths: 22 39 39

   * - Item
     - Controller reset
     - FLR
   * - CC, CSTS
     - 0 (RDY falls)
     - 0
   * - AQA, ASQ, ACQ
     - kept
     - 0
   * - MSI-X mask bits, PBA
     - kept
     - masks 1, PBA clear
   * - MSI-X address and data
     - kept
     - kept
   * - Notice to firmware
     - ``EVT_RESET_DONE``
     - ``CR_OK`` response to ``CTL_FLR``

An access whose AW or AR handshake follows the end (for an FLR, the response
handshake) sees the values above, and a CC write setting EN in the first
cycle after the end starts an enable. An FLR that starts during a controller
reset of the same function takes the drain over, sends no second flush
marker, and ends with the FLR response and no ``EVT_RESET_DONE``. An FLR
that starts in the last two cycles of the controller reset does not take it
over. The controller reset then ends with ``EVT_RESET_DONE``, and the FLR
runs a drain of its own after it, with a second flush marker on each command
queue, and ends with its response. Neither outcome is ever lost or merged
with the other.

The last two cycles are seen at the ports as follows. Let E be the first
cycle in which the AR handshake of a CSTS read of f returns RDY clear, with
such a read offered in every cycle and no other BAR access. With the control
port holding no other request, a ``CTL_FLR`` of f accepted at cycle E - 2 or
earlier, after the start, takes the controller reset over, and one accepted
at E - 1 or E starts in its last two cycles. One accepted after E starts an
FLR of its own once the controller reset has ended, which looks the same at
the ports.

A controller reset that would follow an enable whose CC.EN was cleared
before it completed (see `Ordering and collisions`_) is not run when an FLR
of the function starts before the enable completes. The FLR absorbs it, so
it raises no ``EVT_RESET_DONE``, even when the enable completes in the last
cycle of the FLR.

Ordering and collisions
-----------------------

Where two requests meet on one address or resource, the outcome is as below.
Where an order is called free, the model must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Two writes to one register or doorbell
     - They take effect in AW order and the later value remains. The two
       halves of a 64-bit write take effect lower first.
   * - SQ tail doorbell while a fetch of that SQ is in flight
     - The tail is never lost. Every entry up to the latest tail is fetched
       exactly once, in queue order. Which fetch takes a given entry is
       free.
   * - Completion and CQ head doorbell on one CQ
     - They are handled one at a time, in the order they reach the
       completion engine, which is free when they arrive together. The range
       check uses the tail as of the doorbell's turn. No CQE is written into
       a slot that the last head handled has not freed. Parked completions
       are written in arrival order after the doorbell that frees their
       slots.
   * - Two completions for one CQ
     - Completions from one source that are not held produce CQEs in
       message order. Between sources, between held and other completions,
       and for completions made by the hardware, the order is free.
   * - Transfer request and completion of one tag
     - On one queue the completion follows the transfer. It is held until
       the transfer's done, and the CQE's AW follows the last write response
       of the transfer's data. Whether the done or the CQE comes out first is
       free. A transfer request sent after the completion is rejected.
   * - Messages for one tag from both sources
     - Only the source the command was dispatched to is served. The other
       source's requests get ``XD_REJECT`` and its completions are stray.
   * - CQE event and unmask of one vector
     - At least one MSI-X write follows both. Every MSI-X write follows the
       B responses of the CQEs it signals. Any CQE whose event the interrupt
       unit has not yet taken when the unmask takes effect may give an
       MSI-X write of its own, and whether that event and the pending bit
       give one write or two is free. No bound in cycles is given from a
       CQE's B response to the take of its event, which waits behind the
       responses of earlier CQE writes, behind MSI-X table accesses and
       while 255 MSI-X writes are owed.
   * - MSI-X table write and a firing of that vector
     - The write uses the entry either before or after the table write.
   * - SQ delete and SQ tail doorbell
     - A doorbell accepted before the delete request may or may not have its
       entries fetched, and each entry fetched gets exactly one CQE, normal
       or with SQ Deletion status. A doorbell after the delete request and
       before its response is ignored, with or without the event of a
       doorbell to a missing queue, which is free. After the response the SQ
       does not exist, so a doorbell raises an event.
   * - CQ delete and CQ head doorbell
     - A doorbell before the response is either taken or handled as one to a
       missing queue, which is free. After the response it raises an event.
   * - Abort request and the target SQE in flight
     - The command is either aborted (``CR_ABORTED``) or not
       (``CR_NOT_FOUND``), never both, and an aborted command is never
       dispatched.
   * - Queue create and later doorbells
     - A doorbell whose W handshake follows the create response finds the
       queue with fresh pointers, and one before the create request is
       accepted finds no queue. In between, either is free.
   * - Setting change and commands in flight
     - Commands parsed after the response use the new namespace or opcode
       setting, and commands already parsed keep the old one. For commands
       parsed between the request and the response, which setting applies is
       free.
   * - Event rearm and a new event of that type
     - An event raised after the rearm response is sent. An event raised
       before the rearm request is accepted is handled as disarmed. Between
       the two the outcome is free. An invalid doorbell's event counts as
       raised at any cycle from the W handshake of its beat to 16 cycles
       after the B response of its write. An MSI-X write's error counts as
       raised at any cycle from its B handshake to 132 cycles after the
       latest B handshake of that write and of every earlier MSI-X write,
       because the block passes the responses of MSI-X writes on in the
       order of their AW handshakes. An event sent between the rearm's
       acceptance and its response disarms the type again until the next
       rearm.
   * - CC.EN cleared during the enable sequence
     - The enable completes internally, the controller reset follows, and
       CSTS.RDY is never seen set.
   * - Controller reset or FLR and traffic of that function
     - As under `Controller reset and FLR`_. A CQE write issued before the
       start, or one of the 2 writes that the AW register can still hold,
       may appear in host memory, and whether its MSI-X write follows is
       free.
   * - FLR and control requests of that function
     - As under `Controller reset and FLR`_. Requests answered before the
       FLR is accepted are unaffected.
   * - Traffic of a function and the start of its FLR
     - A BAR access or other traffic of the function between the acceptance
       of ``CTL_FLR`` and the start of the FLR is handled either as before
       the start or as after it, which is free. A BAR access whose handshake
       comes before the acceptance is handled as before the start, as under
       `Controller reset and FLR`_.
   * - BAR access and the end of an FLR
     - Accesses whose handshake falls between the FLR's internal end and its
       response handshake may see zero or the default values.
   * - Second ``CTL_FLR`` and the end of an FLR
     - A ``CTL_FLR`` accepted from a few cycles before the first FLR's
       internal end until its response handshake is answered ``CR_BUSY`` or
       starts a new FLR, which is free.
   * - ``CTL_FLR`` and the end of a controller reset
     - As under `Controller reset and FLR`_, with the boundary at E - 2.
       When the control port holds other requests, a ``CTL_FLR`` accepted
       within 8 cycles of that boundary either takes the reset over or runs
       after it, which is free.

Measured targets
----------------

The targets are measured at the ports with the host model's latency L, the
number of cycles from a read's AR handshake to its first R beat, at 533
cycles plus or minus 25%, and the back end answering at once.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Target
     - Measured as
     - Limit
   * - Doorbell to dispatch
     - cycles from the W beat handshake of an SQ tail doorbell write to the
       first cycle ``o_be_cmd_valid`` is high for the command it makes
       available, with no other traffic
     - L + 48 cycles
   * - Light function latency
     - the same, for a function issuing one command at a time while another
       function saturates the block, 99.9th percentile
     - L + 600 cycles
   * - Throughput
     - 4 KB random reads over 64 queues at depth 32, in a window after
       warm-up: cycles with a host W beat handshake over all cycles, and
       cycles per completed command
     - at least 90%, and at most 142 cycles
   * - DMA fairness
     - eight saturating functions at equal weights, four with 4 KB and four
       with 128 KB transfers, host data bytes per function over 200,000
       cycles, excluding SQE, list, CQE and MSI-X traffic
     - 12.5% plus or minus 1.5% each
   * - Arbitration classes
     - each class's fraction of the SQEs fetched from one function with all
       high, medium and low SQs backlogged, over 20,000 fetches, divided by
       (W + 1) / (HPW + MPW + LPW + 3) with W the class's weight field
     - 0.98 to 1.02

Each read of a run draws its own latency within the 25%, and a limit that
adds to L uses its nominal 533 cycles, except doorbell to dispatch, where L
is the latency of the command's own SQE read. The host model adds no
back-pressure, and it answers each write burst a latency drawn the same way
after WLAST. A command counts as completed at the AW handshake of its CQE.
The 99.9th percentile is taken by nearest rank, so with fewer than 1,000
samples it is the largest sample. An SQ is backlogged while it holds rung
entries not yet fetched, and a read that takes the last of them ends the
backlog.

The light-function limit also holds for the completions of such a function
while other functions saturate the host write channel. The AW of its CQE
write follows the handshake of its completion message, sent after the done
of the command's last transfer, and the AW of its MSI-X write follows the
CQE's B response, each by at most L + 600 cycles.
