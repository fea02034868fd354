Kobe-NPU interface specification
================================

Kobe-NPU is a convolution accelerator with one 16 x 32 INT8 multiply-accumulate array. Software writes layer descriptors into a ring in system memory and writes the ring's tail register. The block fetches each descriptor, reads its input tensor, weights and parameters over its AXI4 manager port, computes the layer and writes the output tensor back. Two software clients can share the block, each with its own ring and registers, and a client of higher priority can preempt the other's layer at a tile boundary. Every layer is one descriptor, and the descriptor selects the layer's mode: standard convolution, depthwise convolution, modulated deformable convolution or matrix multiply, with INT8, INT4 or codebook-coded weights, or one of the two sampling modes, attention sampling and ROI alignment. The activation and weight scratchpads carry an error-correcting code that corrects a single-bit error in the read path without a cycle of delay.

This document defines everything that can be observed at the block's ports: the port behaviour, the registers, the descriptor encoding and its validity rules, the memory formats, the exact integer arithmetic of every mode and the scratchpad error protection. A transaction-level model written from this document alone must reproduce the output memory image, the register values and the interrupt outputs bit for bit, except for values that depend on timing: the performance counters, the count of corrected scratchpad reads, the ECC location registers when more than one stored word is in error, the error code when an uncorrectable scratchpad error and an AXI error meet in one drain, and, with two clients, which client's layer runs when and where a layer is cut (see `Scratchpad ECC`_, `Results with two clients`_ and `Concurrent requests`_). With two clients, each client's memory image, registers and interrupt are those of its own ring run alone, provided that software keeps the two clients' memory apart.

Ports
-----

All ports are synchronous to ``clk_i``. The block has one clock domain and one reset.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously
   * - ``apb_psel_i``
     - in
     - 1
     - APB4 select
   * - ``apb_penable_i``
     - in
     - 1
     - APB4 enable
   * - ``apb_pwrite_i``
     - in
     - 1
     - APB4 write
   * - ``apb_paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``apb_pready_o``
     - out
     - 1
     - APB4 ready
   * - ``apb_pslverr_o``
     - out
     - 1
     - APB4 error response
   * - ``axi_awid_o``
     - out
     - 4
     - Write address ID, always 0
   * - ``axi_awaddr_o``
     - out
     - 40
     - Write address
   * - ``axi_awlen_o``
     - out
     - 8
     - Burst length minus one
   * - ``axi_awsize_o``
     - out
     - 3
     - Always 3'b100 (16 bytes)
   * - ``axi_awburst_o``
     - out
     - 2
     - Always 2'b01 (INCR)
   * - ``axi_awlock_o``
     - out
     - 1
     - Always 0 (normal access)
   * - ``axi_awcache_o``
     - out
     - 4
     - Always 4'b0011
   * - ``axi_awprot_o``
     - out
     - 3
     - Always 3'b000
   * - ``axi_awvalid_o``, ``axi_awready_i``
     - out, in
     - 1
     - Write address handshake
   * - ``axi_wdata_o``
     - out
     - 128
     - Write data
   * - ``axi_wstrb_o``
     - out
     - 16
     - Write strobes
   * - ``axi_wlast_o``
     - out
     - 1
     - Last beat of a write burst
   * - ``axi_wvalid_o``, ``axi_wready_i``
     - out, in
     - 1
     - Write data handshake
   * - ``axi_bid_i``
     - in
     - 4
     - Write response ID
   * - ``axi_bresp_i``
     - in
     - 2
     - Write response
   * - ``axi_bvalid_i``, ``axi_bready_o``
     - in, out
     - 1
     - Write response handshake
   * - ``axi_arid_o``
     - out
     - 4
     - Read address ID
   * - ``axi_araddr_o``
     - out
     - 40
     - Read address
   * - ``axi_arlen_o``
     - out
     - 8
     - Burst length minus one
   * - ``axi_arsize_o``
     - out
     - 3
     - Always 3'b100 (16 bytes)
   * - ``axi_arburst_o``
     - out
     - 2
     - Always 2'b01 (INCR)
   * - ``axi_arlock_o``
     - out
     - 1
     - Always 0 (normal access)
   * - ``axi_arcache_o``
     - out
     - 4
     - Always 4'b0011
   * - ``axi_arprot_o``
     - out
     - 3
     - Always 3'b000
   * - ``axi_arvalid_o``, ``axi_arready_i``
     - out, in
     - 1
     - Read address handshake
   * - ``axi_rid_i``
     - in
     - 4
     - Read data ID
   * - ``axi_rdata_i``
     - in
     - 128
     - Read data
   * - ``axi_rresp_i``
     - in
     - 2
     - Read response
   * - ``axi_rlast_i``
     - in
     - 1
     - Last beat of a read burst
   * - ``axi_rvalid_i``, ``axi_rready_o``
     - in, out
     - 1
     - Read data handshake
   * - ``irq_o``
     - out
     - 2
     - Level interrupts, active high, bit c for client c (see `Two clients`_)
   * - ``ecc_ce_o``
     - out
     - 1
     - Corrected scratchpad error, high for one cycle per cycle with a report (see `Scratchpad ECC`_)
   * - ``ecc_ue_o``
     - out
     - 1
     - Uncorrectable scratchpad error, high for one cycle per cycle with a report

Reset
~~~~~

``rst_ni`` low resets the whole block at once. Its release is synchronized inside the block, so the block leaves reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. While the block is in reset, ``apb_pready_o``, ``apb_pslverr_o``, both bits of ``irq_o``, ``ecc_ce_o``, ``ecc_ue_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_arvalid_o``, ``axi_rready_o`` and ``axi_bready_o`` are low, so no port accepts or starts a transfer. From the first cycle after the block leaves reset every register holds its reset value and an APB access completes normally.

A reset returns all control state to idle and clears the ring pointers, the error state and the interrupt status of both clients, the contexts of both clients, the ECC registers and a pending error injection. ``CLIENT_CTRL`` returns to its reset value, so both clients have normal priority and preemption is enabled. Nothing that was computed before the reset is kept. When the block leaves reset it writes zero into every word of both scratchpads (see `Scratchpad initialization`_), so they read as zero until they are loaded. The contents of every other on-chip memory are undefined after reset.

The memory side must be reset together with the block. The block does not track transactions across a reset, so an AXI response to a request issued before the reset must never arrive after it. This is an integration rule: the interconnect and memory behind ``axi_*`` are reset whenever ``rst_ni`` is asserted.

APB4 port
~~~~~~~~~

The port is an APB4 completer with 32-bit data. Every access completes without wait states: ``apb_pready_o`` is high in every access phase once the block is out of reset. A transfer whose setup phase falls in reset, so that its access phase is under way when the block leaves reset, gets one wait state: ``apb_pready_o`` rises in the second cycle after the block leaves reset. A transfer whose setup phase is in the first cycle after the block leaves reset has no wait state. A write takes effect at the end of its access phase, so the next transfer sees it. The read data and the decision to refuse an access are taken in the setup phase. ``apb_pstrb_i`` selects the bytes written, ``apb_pprot_i`` is ignored, and only the low 12 address bits are decoded. Registers are word aligned, and the two low address bits are ignored.

``apb_pslverr_o`` is high in the access phase of an access that is refused. A refused write changes nothing, except that a refused ``RING_TAIL`` write records an error as described below. A refused read returns zero. The refused accesses are:

- any access to an offset that is not in the register map, which includes every offset from 0x800 to 0xFFF that does not hold one of client 1's registers (see `Client 1's registers`_);
- a write to a read-only register (``ID``, ``STATUS``, ``RING_HEAD``, ``ERR_CODE``, ``ERR_INDEX``, ``ERR_ROI``, ``PERF_CYCLES``, ``PERF_MAC``, ``PERF_STALL_EMPTY``, ``PERF_STALL_MISS``, ``PERF_STALL_WEIGHT``, ``PERF_STALL_HAZARD``, ``PERF_READS_PEAK``, ``PERF_READS_SUM``, ``ECC_STATUS``, ``ECC_CE_LOC``, ``ECC_UE_LOC``, ``ECC_CE_COUNT``, ``ECC_INJECT_LOC``), in client 0's half and, for those that it holds, in client 1's half;
- a write to a client's ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` while that client's ``STATUS.BUSY`` is set;
- a write to a client's ``RING_SIZE`` with a value above 12;
- a write to a client's ``RING_TAIL`` with a value not below the entry count of that client's ring.

A refusal depends only on the state of the client whose register is accessed. The other client's state, and whether it owns the block, never causes or prevents a refusal.

The range checks of ``RING_SIZE`` and ``RING_TAIL`` apply to the value after the strobes are applied, that is the written bytes merged with the register's current bytes. The whole 32-bit word is compared, bits not named included.

AXI4 manager port
~~~~~~~~~~~~~~~~~

The block is the only manager on its AXI4 port. Every burst is INCR with 16-byte beats, at most 256 beats long, and never crosses a 4 KiB address boundary. Read addresses of a burst start at a 16-byte boundary. Write bursts start at a 16-byte boundary and use ``axi_wstrb_o`` for partial beats. ``axi_awlen_o`` and ``axi_arlen_o`` give the burst length minus one.

Up to 16 reads are outstanding at a time. Every outstanding read has its own ID, and an ID is reused only after the last beat of its burst has been received. Read data of different IDs may return in any order and interleaved beat by beat. Writes all use ID 0, so their responses return in order. Write data may be sent before or after its address.

The block's reads and writes are not ordered with respect to each other, except where the fence flag of a descriptor orders them (see `Descriptor ring`_). The block never reads an address that it writes within the same descriptor, provided the descriptor's tensors do not overlap.

A read response of SLVERR or DECERR, or a write response of SLVERR or DECERR, is an AXI error (see `Errors`_). EXOKAY is never requested and is treated as OKAY.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B420100
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``, bit 1 ``ABORT``, bit 2 ``ERR_CLR``, bit 3 ``ECC_CLR``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x8
     - Bit 0 ``BUSY``, bit 1 ``HALTED``, bit 2 ``ABORTING``, bit 3 ``ECC_INIT``, bit 4 ``PREEMPTED``
   * - 0x00C
     - ``INT_STATUS``
     - W1C
     - 0
     - Bit 0 ``DONE``, bit 1 ``ERROR``, bit 2 ``ABORTED``, bit 3 ``ECC_CE``
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - 0
     - Bits 3:0, one enable for each ``INT_STATUS`` bit
   * - 0x014
     - ``RING_BASE_LO``
     - RW
     - 0
     - Bits 31:7 are ring base address bits 31:7, bits 6:0 read as zero
   * - 0x018
     - ``RING_BASE_HI``
     - RW
     - 0
     - Bits 7:0 are ring base address bits 39:32
   * - 0x01C
     - ``RING_SIZE``
     - RW
     - 0
     - Bits 3:0 are log2 of the number of ring entries, 0 to 12
   * - 0x020
     - ``RING_HEAD``
     - RO
     - 0
     - Bits 11:0, index of the oldest descriptor not yet completed
   * - 0x024
     - ``RING_TAIL``
     - RW
     - 0
     - Bits 11:0, index one past the last descriptor written by software
   * - 0x028
     - ``ERR_CODE``
     - RO
     - 0
     - Bits 7:0, code of the first error since the last clear
   * - 0x02C
     - ``ERR_INDEX``
     - RO
     - 0
     - Bits 11:0, descriptor index of that error
   * - 0x030
     - ``PERF_CYCLES``
     - RO
     - 0
     - Counted cycles, wrapping at 2^32
   * - 0x034
     - ``PERF_MAC``
     - RO
     - 0
     - Steps of the MAC array whose sample left the sample queue in a counted cycle, wrapping at 2^32
   * - 0x038
     - ``PERF_CTRL``
     - W
     - 0
     - Bit 0 written as 1 clears every performance counter, reads as zero
   * - 0x03C
     - ``PERF_STALL_EMPTY``
     - RO
     - 0
     - Counted cycles in which the sample queue was empty, wrapping at 2^32
   * - 0x040
     - ``PERF_STALL_MISS``
     - RO
     - 0
     - Counted cycles in which the head sample waited for its gather lines, wrapping at 2^32
   * - 0x044
     - ``PERF_STALL_WEIGHT``
     - RO
     - 0
     - Counted cycles in which the head sample waited for its weight block, wrapping at 2^32
   * - 0x048
     - ``PERF_STALL_HAZARD``
     - RO
     - 0
     - Counted cycles in which the head sample waited for the accumulator, wrapping at 2^32
   * - 0x04C
     - ``PERF_READS_PEAK``
     - RO
     - 0
     - Bits 4:0, the largest number of AXI reads in flight in any counted cycle
   * - 0x050
     - ``PERF_READS_SUM``
     - RO
     - 0
     - Sum over counted cycles of the number of AXI reads in flight, wrapping at 2^32
   * - 0x054
     - ``ERR_ROI``
     - RO
     - 0
     - Bits 9:0, ROI index of that error when it is a record error
   * - 0x058
     - ``ECC_STATUS``
     - RO
     - 0
     - Bit 0 ``ACT_CE``, bit 1 ``WGT_CE``, bit 2 ``ACT_UE``, bit 3 ``WGT_UE``, sticky (see `ECC registers`_)
   * - 0x05C
     - ``ECC_CE_LOC``
     - RO
     - 0
     - Location of the first corrected error since reset or ``ECC_CLR``
   * - 0x060
     - ``ECC_UE_LOC``
     - RO
     - 0
     - Location of the first uncorrectable error since reset or ``ECC_CLR``
   * - 0x064
     - ``ECC_CE_COUNT``
     - RO
     - 0
     - Bits 15:0 activation, bits 31:16 weight scratchpad, corrected codeword reads, each saturating at 0xFFFF
   * - 0x068
     - ``ECC_INJECT``
     - RW
     - 0
     - Bit 0 ``ARM``, bit 1 ``MEM``, bits 3:2 ``CODEWORD``, bit 4 ``DOUBLE``, bits 14:8 ``BIT_A``, bits 22:16 ``BIT_B``
   * - 0x06C
     - ``ECC_INJECT_LOC``
     - RO
     - 0
     - Location that took the last injection
   * - 0x070
     - ``CLIENT_CTRL``
     - RW
     - 0x10
     - Bit 0 ``HIGH0``, bit 1 ``HIGH1``, bit 4 ``PREEMPT`` (see `Client control`_)

Bits not named read as zero and ignore writes.

The block serves two clients, each with its own ring and its own copy of the client registers: ``CTRL``, ``STATUS``, ``INT_STATUS``, ``INT_ENABLE``, ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE``, ``RING_HEAD``, ``RING_TAIL``, ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ROI``. The table above is client 0's half of the map, 0x000 to 0x7FF, with client 0's registers at their offsets of release 1.0, so software written for one client runs unchanged as client 0. The global registers (``ID``, the performance counters and ``PERF_CTRL``, the ECC registers and ``CLIENT_CTRL``) exist once, in client 0's half. Client 1's registers are in the other half (see `Client 1's registers`_). Elsewhere in this document a client register named without its client is the register of the client whose ring, descriptor or request is meant.

``CTRL.ENABLE`` lets the command processor start new descriptors of its client. When it is cleared, descriptors that have already started run to completion and no further descriptor of the client starts. A layer that was cut by preemption has started, so it resumes and completes while ``ENABLE`` is clear (see `Two clients`_). ``CTRL.ABORT``, ``CTRL.ERR_CLR`` and ``CTRL.ECC_CLR`` act when written as 1 and always read as zero. ``CTRL.ECC_CLR`` acts on the global ECC registers and exists only in client 0's ``CTRL``.

``STATUS.BUSY`` of a client is set while any of the following holds:

- the client owns the command processor, and one of its descriptors has started and not completed, one of its descriptor fetches is outstanding, or an error drain of the client runs;
- the client holds a context, that is ``STATUS.PREEMPTED`` is set;
- the client's ``ENABLE`` is set, its ``HALTED`` is clear and its ring holds a descriptor;
- an abort of the client runs.

A halted client is not busy, because an error clears its context, so software can set up a new ring for it. A client that waits for the other to release the block is busy when its ring holds a descriptor and it is enabled. ``STATUS.HALTED`` is set from the moment an error halts the client until its ``ERR_CLR`` is written. ``STATUS.ABORTING`` is set from an abort request until the abort completes. ``STATUS.ECC_INIT`` is set while the scratchpads are initialized after reset. It is a state of the block and reads the same in both halves. ``STATUS.PREEMPTED`` is set while the client holds a context. It reads 1 from the cycle after the client's layer is cut, and 0 again from the cycle after the resumed layer starts or after an abort, an error or a reset clears the context.

``INT_STATUS`` bits are set by events of their own client and cleared by writing 1. A bit that is set by an event in the same cycle as it is cleared stays set. ``irq_o[c]`` is high while any bit of client c's ``INT_STATUS`` and the same bit of client c's ``INT_ENABLE`` are both set. Both bits are registered outputs. ``INT_STATUS.ECC_CE`` and its enable exist only in client 0's half, so corrected scratchpad errors raise ``irq_o[0]`` alone.

``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ROI`` of a client hold the first error of that client recorded since reset or since the client's last ``ERR_CLR``. A later error of the client while its ``ERR_CODE`` is nonzero sets its ``INT_STATUS.ERROR`` again but does not change them. ``ERR_ROI`` is written together with ``ERR_CODE``: it takes the index of the failing ROI for ``ErrRoiRecord`` (0x1C) and 0 for every other code. An error is always recorded in the registers of exactly one client, the one that owns the block when the error occurs, or, for a refused ``RING_TAIL`` write, the one whose register was written.

The performance counters are global. They count the cycles and events of both clients together (see `Performance`_).

Client 1's registers
~~~~~~~~~~~~~~~~~~~~

Client 1's registers sit at client 0's offsets plus 0x800, so that the SoC's APB firewall can give each 2 KiB half of the map to a different software domain. Each behaves as client 0's register of the same name, for client 1's ring, with the differences given in the table.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x804
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``, bit 1 ``ABORT``, bit 2 ``ERR_CLR``. Bit 3 reads as zero and ignores writes
   * - 0x808
     - ``STATUS``
     - RO
     - 0x8
     - Bit 0 ``BUSY``, bit 1 ``HALTED``, bit 2 ``ABORTING``, bit 3 ``ECC_INIT``, bit 4 ``PREEMPTED``
   * - 0x80C
     - ``INT_STATUS``
     - W1C
     - 0
     - Bit 0 ``DONE``, bit 1 ``ERROR``, bit 2 ``ABORTED``. Bit 3 reads as zero
   * - 0x810
     - ``INT_ENABLE``
     - RW
     - 0
     - Bits 2:0, one enable for each ``INT_STATUS`` bit
   * - 0x814
     - ``RING_BASE_LO``
     - RW
     - 0
     - As at 0x014
   * - 0x818
     - ``RING_BASE_HI``
     - RW
     - 0
     - As at 0x018
   * - 0x81C
     - ``RING_SIZE``
     - RW
     - 0
     - As at 0x01C
   * - 0x820
     - ``RING_HEAD``
     - RO
     - 0
     - As at 0x020
   * - 0x824
     - ``RING_TAIL``
     - RW
     - 0
     - As at 0x024
   * - 0x828
     - ``ERR_CODE``
     - RO
     - 0
     - As at 0x028
   * - 0x82C
     - ``ERR_INDEX``
     - RO
     - 0
     - As at 0x02C
   * - 0x854
     - ``ERR_ROI``
     - RO
     - 0
     - As at 0x054

Every other offset from 0x800 to 0xFFF is refused with ``apb_pslverr_o``, reads as zero and has no effect. These are the offsets of the global registers plus 0x800 (0x800, 0x830 to 0x850 and 0x858 to 0x870) and the unmapped offsets 0x874 to 0xFFC. The refused writes of `APB4 port`_ apply to client 1's own registers as to client 0's.

Client control
~~~~~~~~~~~~~~

``CLIENT_CTRL`` sets the priority of each client and enables preemption. It is global and exists only at 0x070.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bit
     - Field
     - Reset
     - Meaning
   * - 0
     - ``HIGH0``
     - 0
     - Client 0 has high priority when set, normal priority when clear
   * - 1
     - ``HIGH1``
     - 0
     - Client 1 has high priority when set, normal priority when clear
   * - 4
     - ``PREEMPT``
     - 1
     - A client of strictly higher priority than the owner of the block cuts the owner's running layer at its next unit boundary

The arbitration and the cut request follow the register from the cycle after the write's access phase. A write never stops a switch that has already begun, and it never clears a context (see `Two clients`_).

Descriptor ring
---------------

The ring is an array of 2^``RING_SIZE`` descriptors of 128 bytes at the ring base address, which is 128-byte aligned. Entry ``i`` is at base + 128 x i. Indices count modulo the entry count. The descriptors from ``RING_HEAD`` up to but not including ``RING_TAIL`` are valid, so the ring is empty when the two are equal and holds at most 2^``RING_SIZE`` - 1 descriptors.

Software writes descriptors into memory and then writes ``RING_TAIL``. Each write of ``RING_TAIL`` is a doorbell and may come at any time, also while the block is busy. The block then processes the descriptors from the head to the new tail in ring order. A write of ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` that is accepted sets both ``RING_HEAD`` and ``RING_TAIL`` of its client to 0.

The block fetches descriptors ahead of their execution, but never at or beyond the tail, and each descriptor is fetched once unless an error, an abort or a switch between clients intervenes (see `Two clients`_). Software must not change a descriptor between the doorbell and its completion.

A descriptor completes when all of its output has been written and every write has received its response. ``RING_HEAD`` then advances past it, and if its ``irq_en`` flag is set, ``INT_STATUS.DONE`` is set. Descriptors complete in ring order.

Without a fence, the next descriptor may start before the current one has completed, so its reads may overlap the current one's writes. Software must then ensure that the two descriptors touch no common memory. A descriptor with the ``fence`` flag set starts only after every earlier descriptor has completed, so its reads see all earlier outputs.

Descriptor encoding
-------------------

A descriptor is 128 bytes, read as 32 little-endian 32-bit words. Addresses are 40 bits, split into a low word and the low byte of a high word. Strides are unsigned byte counts of 32 bits, and address arithmetic wraps modulo 2^40.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Word
     - Name
     - Contents
   * - 0
     - ``ctrl``
     - See below
   * - 1
     - ``geom``
     - See below
   * - 2
     - ``in_size``
     - Bits 11:0 ``in_w``, bits 27:16 ``in_h``
   * - 3
     - ``channels``
     - Bits 11:0 ``in_c``, bits 27:16 ``out_c``
   * - 4
     - ``out_size``
     - Bits 11:0 ``out_w``, bits 27:16 ``out_h``
   * - 5
     - ``tile``
     - Bits 7:0 ``tile_w``, bits 15:8 ``tile_h``, bits 23:16 ``out_zero_point`` (signed)
   * - 6
     - ``clip``
     - Bits 7:0 ``clip_min`` (signed), bits 15:8 ``clip_max`` (signed)
   * - 7
     - ``attn``, ``roi``
     - Attention shape (see `Attention descriptors`_) or ROI shape (see `ROI alignment descriptors`_), reserved in other modes
   * - 8, 9
     - ``in_base``
     - Input tensor base address
   * - 10
     - ``in_pixel_stride``
     - Input byte stride between horizontally adjacent pixels
   * - 11
     - ``in_row_stride``
     - Input byte stride between rows
   * - 12
     - ``in_group_stride``
     - Input byte stride between channel groups
   * - 13, 14
     - ``out_base``
     - Output tensor base address
   * - 15
     - ``out_pixel_stride``
     - Output byte stride between pixels
   * - 16
     - ``out_row_stride``
     - Output byte stride between rows
   * - 17
     - ``out_group_stride``
     - Output byte stride between channel groups
   * - 18, 19
     - ``wgt_base``
     - Weight base address
   * - 20, 21
     - ``par_base``
     - Post-processing parameter base address
   * - 22, 23
     - ``ofs_base``
     - Offset and mask tensor base address
   * - 24
     - ``ofs_pixel_stride``
     - Offset tensor byte stride between pixels
   * - 25
     - ``ofs_row_stride``
     - Offset tensor byte stride between rows
   * - 26, 27
     - ``ofs_wgt_base``
     - Weight base address of the fused offset convolution
   * - 28, 29
     - ``ofs_par_base``
     - Parameter base address of the fused offset convolution
   * - 30, 31
     - ``codebook_base``
     - Codebook base address (see `Codebook weights`_), reserved when ``codebook`` is 0

In words 9, 14, 19, 21, 23, 27, 29 and 31, bits 7:0 are address bits 39:32 and bits 31:8 are reserved. Every bit of words 0 to 6 that no field names is reserved, as is word 7 except in attention sampling and ROI alignment. When ``codebook`` is 0, every bit of words 30 and 31 is reserved. Every reserved bit must be zero.

.. list-table:: Word 0, ``ctrl``
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``opcode``
     - 0 convolution, 1 depthwise convolution, 2 deformable convolution, 3 matrix multiply, 4 attention sampling, 5 ROI alignment
   * - 4
     - ``wgt_int4``
     - Weights are INT4 (0: INT8)
   * - 5
     - ``irq_en``
     - Set ``INT_STATUS.DONE`` when the descriptor completes
   * - 6
     - ``fence``
     - Start only after every earlier descriptor has completed
   * - 7
     - reserved
     -
   * - 8
     - ``mask_en``
     - Deformable layer uses modulation masks
   * - 9
     - ``offset_src_mem``
     - Deformable offsets and masks are read from ``ofs_base`` (0: computed by the fused offset convolution)
   * - 11:10
     - ``offset_groups_log2``
     - Offset groups G = 1, 2 or 4 (value 3 is invalid)
   * - 12
     - ``relu``
     - Apply ReLU in requantization
   * - 14:13
     - ``pool``
     - 0 none, 1 max over 1 x 2 (horizontal pairs), 2 max over 2 x 1 (vertical pairs), 3 max over 2 x 2
   * - 15
     - ``out_offsets``
     - Convolution output is written as offsets and masks (see `Offset output`_)
   * - 23:16
     - ``pad_value``
     - Signed value of input positions outside the image in standard, depthwise and matrix layers
   * - 24
     - reserved
     -
   * - 26:25
     - ``codebook``
     - 0 plain weights, 1 codebook with 4-bit indices, 2 codebook with 2-bit indices (value 3 is invalid, see `Codebook weights`_)
   * - 31:27
     - reserved
     -

.. list-table:: Word 1, ``geom``
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``kernel_h``
     - Kernel height, 1 to 7
   * - 5:3
     - ``kernel_w``
     - Kernel width, 1 to 7
   * - 7:6
     - ``stride_h``
     - Vertical stride, 1 or 2
   * - 9:8
     - ``stride_w``
     - Horizontal stride, 1 or 2
   * - 12:10
     - ``dil_h``
     - Vertical dilation, 1 to 4
   * - 15:13
     - ``dil_w``
     - Horizontal dilation, 1 to 4
   * - 20:16
     - ``pad_top``
     - Rows of padding above the image, 0 to 31
   * - 25:21
     - ``pad_left``
     - Columns of padding left of the image, 0 to 31
   * - 29:26
     - ``margin``
     - Deformable window margin in pixels, 0 to 15
   * - 31:30
     - reserved
     -

The output size is given explicitly, so padding below and right of the image is implied by ``out_w`` and ``out_h``. The tile fields set the size of the output tiles the block computes one at a time (at most 128 pixels). They affect performance and validity but not the result. The margin widens the input window that is held on chip for a deformable layer. It affects performance only.

Attention descriptors
~~~~~~~~~~~~~~~~~~~~~

An attention-sampling layer (opcode 4) samples H heads of D channels each from L feature levels, at P points per level and query, and sums the points of each query, head and channel with their attention weights. The layer has C = H x D channels, so every 16-channel group belongs to one head. Its queries form a grid of ``out_w`` x ``out_h``, and query (ox, oy) has the index q = oy x ``out_w`` + ox. A list of queries has ``out_h`` = 1. The levels are described by a level table in memory (see `Attention level table`_), and every query has a reference point and one attention record per head (see `Attention records and reference points`_).

In this mode the descriptor words are read as follows. A field that must be 0 fails ``ErrAttnField`` otherwise.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Word
     - Name
     - Use in attention sampling
   * - 0
     - ``ctrl``
     - ``opcode`` 4. ``irq_en``, ``fence`` and ``relu`` as in other modes. ``wgt_int4``, ``mask_en``, ``offset_src_mem``, ``offset_groups_log2``, ``pool``, ``out_offsets`` and ``pad_value`` must be 0. ``codebook`` must be 0 by the codebook rules of `Validity rules`_
   * - 1
     - ``geom``
     - Must be 0
   * - 2
     - ``in_size``
     - Must be 0
   * - 3
     - ``channels``
     - ``in_c`` and ``out_c``, both equal to H x D
   * - 4
     - ``out_size``
     - Query grid ``out_w`` x ``out_h``
   * - 5
     - ``tile``
     - ``tile_w`` queries per tile (1 to 128), ``tile_h`` = 1, ``out_zero_point``
   * - 6
     - ``clip``
     - As in other modes
   * - 7
     - ``attn``
     - L, P, D and H (below)
   * - 8, 9
     - ``in_base``
     - Level table base address, a multiple of 128
   * - 10 to 12
     - ``in_pixel_stride``, ``in_row_stride``, ``in_group_stride``
     - Must be 0
   * - 13 to 17
     - ``out_base`` and output strides
     - Output tensor, as in other modes
   * - 18, 19
     - ``wgt_base``
     - Must be 0, because the block uses unit weights and reads none
   * - 20, 21
     - ``par_base``
     - Post-processing parameters, as in other modes
   * - 22, 23
     - ``ofs_base``
     - Record base address, a multiple of 8
   * - 24
     - ``ofs_pixel_stride``
     - Record head stride, a multiple of 8
   * - 25
     - ``ofs_row_stride``
     - Must be 0
   * - 26, 27
     - ``ofs_wgt_base``
     - Reference-point base address, a multiple of 4
   * - 28, 29
     - ``ofs_par_base``
     - Must be 0
   * - 30, 31
     - reserved
     -

In words 19 and 29 only bits 7:0 must be 0 by ``ErrAttnField``, and bits 31:8 are reserved as in other modes.

.. list-table:: Word 7, ``attn``
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``levels``
     - Feature levels L, 1 to 4
   * - 6:4
     - ``points``
     - Points per level P, 1 to 4
   * - 14:8
     - ``head_size``
     - Channels per head D, 16, 32, 48 or 64
   * - 20:16
     - ``heads``
     - Heads H, 1 to 16
   * - 3, 7, 15, 31:21
     - reserved
     -

The block processes a layer in tiles of ``tile_w`` consecutive queries of one row of the query grid, and the last tile of a row holds the queries that remain. The tile width affects performance and validity but not the result.

The level table is read with its descriptor, as one read of eight beats from ``in_base`` after the descriptor's own read and before the next descriptor's, whenever the descriptor's ``opcode`` field is 4. It is therefore read before the descriptor is checked, and before earlier descriptors complete even when ``fence`` is set. When ``in_base`` is not a multiple of 128, the 128 bytes from ``in_base`` rounded down to a multiple of 128 are read, and the descriptor then fails ``ErrAlign``. Software must not change a level table between the doorbell and the completion of the descriptors that name it, and no descriptor may write it. Otherwise abort, AXI errors, fences and completion act on an attention layer as on any other layer.

ROI alignment descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~

An ROI-alignment layer (opcode 5) resamples R regions of interest of one feature map, each onto a grid of ``out_w`` x ``out_h`` bins. A region is a parallelogram, usually a rotated rectangle, given by the position of its first sample and two steps in an ROI record (see `ROI records`_). Every bin is the average of s x s bilinear samples, with the border rule of rotated RoIAlign as the common frameworks define it (see `ROI alignment`_). Bin (j, i) is column j and row i of the grid. Only the first w_r bins of each row are sampled, with w_r given per ROI, so that regions of different lengths share one output shape.

The map is an activation tensor of W x H pixels (``in_w`` x ``in_h``) and C channels at ``in_base``, stored with pixel stride 16 (channel-group planar). The output of every ROI is a tensor of ``out_w`` x ``out_h`` bins with C channels.

In this mode the descriptor words are read as follows. A field that must be 0 fails ``ErrRoiField`` otherwise.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Word
     - Name
     - Use in ROI alignment
   * - 0
     - ``ctrl``
     - ``opcode`` 5. ``irq_en``, ``fence`` and ``relu`` as in other modes. ``wgt_int4``, ``mask_en``, ``offset_src_mem``, ``offset_groups_log2``, ``pool``, ``out_offsets`` and ``pad_value`` must be 0. ``codebook`` must be 0 by the codebook rules of `Validity rules`_
   * - 1
     - ``geom``
     - Must be 0
   * - 2
     - ``in_size``
     - Map width W (``in_w``) and height H (``in_h``), each 1 to 4095
   * - 3
     - ``channels``
     - ``in_c`` and ``out_c``, both equal to C, a multiple of 16 from 16 to 256
   * - 4
     - ``out_size``
     - Bin grid of every ROI, ``out_w`` 1 to 128 and ``out_h`` 1 to 32
   * - 5
     - ``tile``
     - ``tile_w`` must be 0, ``tile_h`` bin rows per tile, ``out_zero_point``
   * - 6
     - ``clip``
     - As in other modes
   * - 7
     - ``roi``
     - s and R (below)
   * - 8, 9
     - ``in_base``
     - Map base address, a multiple of 16
   * - 10
     - ``in_pixel_stride``
     - 16
   * - 11, 12
     - ``in_row_stride``, ``in_group_stride``
     - Map row and group strides, multiples of 16
   * - 13 to 17
     - ``out_base`` and output strides
     - Output tensor of ROI 0, with the bins as its pixels (see `ROI records`_)
   * - 18, 19
     - ``wgt_base``
     - Must be 0, because the block uses unit weights and reads none
   * - 20, 21
     - ``par_base``
     - Post-processing parameters, as in other modes
   * - 22, 23
     - ``ofs_base``
     - ROI table base address, a multiple of 32
   * - 24
     - ``ofs_pixel_stride``
     - ``roi_stride``, the byte distance from the output of one ROI to that of the next, any value
   * - 25
     - ``ofs_row_stride``
     - Must be 0
   * - 26 to 29
     - ``ofs_wgt_base``, ``ofs_par_base``
     - Must be 0
   * - 30, 31
     - reserved
     -

In words 19, 27 and 29 only bits 7:0 must be 0 by ``ErrRoiField``, and bits 31:8 are reserved as in other modes.

.. list-table:: Word 7, ``roi``
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``samples_log2``
     - Samples per bin along each axis, s = 1, 2 or 4 for 0, 1 or 2 (value 3 is invalid)
   * - 26:16
     - ``rois``
     - ROIs R, 1 to 1024
   * - 15:2, 31:27
     - reserved
     -

The block processes a layer ROI by ROI, each ROI channel group by channel group, in tiles of ``tile_h`` bin rows of ``out_w`` bins. The last tile of an ROI and channel group holds the rows that remain. The tile height affects performance and validity but not the result.

The ROI table is read during the layer, not with the descriptor. Records are read in ROI order, each once unless an error or abort intervenes, at most two ahead of the ROI that the block is processing, and never past the record of ROI R - 1. Because no record is read before the descriptor starts, a descriptor with ``fence`` set sees records written by earlier descriptors. A record is checked when it arrives, and a record that fails stops the layer before its ROI (see `Errors`_). Otherwise abort, AXI errors, fences and completion act on an ROI-alignment layer as on any other layer.

Validity rules
~~~~~~~~~~~~~~

A descriptor is checked before it starts. The rules are checked in the order of the table, and the first that fails gives the error code. A descriptor that fails does not start. The error is recorded when the descriptor would start, that is while ``ENABLE`` is set and once every earlier descriptor has completed, so ``ERR_INDEX`` equals ``RING_HEAD`` (see `Errors`_).

In the table, G is 2^``offset_groups_log2``. Conditions on a mode apply only to descriptors of that mode. In an attention layer, L, P, D and H are the fields of word 7, and a level l is used when l < L. In an ROI-alignment layer, ``samples_log2`` and R are the fields of word 7.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - The descriptor fails when
   * - 0x01
     - ``ErrOpcode``
     - ``opcode`` is above 5
   * - 0x02
     - ``ErrReserved``
     - any reserved bit is set
   * - 0x1D
     - ``ErrCodebookField``
     - ``codebook`` is 3
   * - 0x1E
     - ``ErrCodebookWidth``
     - ``codebook`` is 1 or 2 and ``wgt_int4`` is set
   * - 0x1F
     - ``ErrCodebookMode``
     - ``codebook`` is 1 or 2 in an attention-sampling or ROI-alignment layer
   * - 0x22
     - ``ErrCodebookAlign``
     - ``codebook`` is 1 or 2 and ``codebook_base`` is not a multiple of 16
   * - 0x12
     - ``ErrAttnField``
     - an attention layer has a nonzero field that must be 0 in `Attention descriptors`_
   * - 0x13
     - ``ErrAttnShape``
     - an attention layer has L or P outside 1 to 4, D other than 16, 32, 48 or 64, or H outside 1 to 16
   * - 0x19
     - ``ErrRoiField``
     - an ROI-alignment layer has a nonzero field that must be 0 in `ROI alignment descriptors`_
   * - 0x1A
     - ``ErrRoiShape``
     - an ROI-alignment layer has ``samples_log2`` 3, R outside 1 to 1024, ``out_w`` above 128, ``out_h`` above 32, ``in_c`` not a multiple of 16 or above 256, or ``out_c`` different from ``in_c``
   * - 0x03
     - ``ErrKernel``
     - a layer other than attention sampling or ROI alignment has ``kernel_h`` or ``kernel_w`` 0, a depthwise kernel is not 3 x 3 or 5 x 5, a deformable kernel is not 3 x 3, or a matrix-multiply kernel is not 1 x 1
   * - 0x04
     - ``ErrStride``
     - a layer other than attention sampling or ROI alignment has a stride that is not 1 or 2, or a matrix-multiply stride is not 1
   * - 0x05
     - ``ErrDilation``
     - a layer other than attention sampling or ROI alignment has a dilation that is 0 or above 4, or a matrix-multiply dilation is not 1
   * - 0x06
     - ``ErrSize``
     - any of ``in_c``, ``out_c``, ``out_w``, ``out_h`` is 0, a layer other than attention sampling has ``in_w`` or ``in_h`` 0, or a matrix multiply has nonzero padding or ``out_w`` different from ``in_w`` or ``out_h`` different from ``in_h``
   * - 0x14
     - ``ErrAttnChannels``
     - an attention layer has ``in_c`` or ``out_c`` different from H x D
   * - 0x0D
     - ``ErrChannels``
     - a depthwise layer has ``out_c`` different from ``in_c``
   * - 0x10
     - ``ErrWeightWidth``
     - a depthwise layer has INT4 weights
   * - 0x09
     - ``ErrOffsetGroups``
     - ``offset_groups_log2`` is 3, a deformable layer has ``in_c`` not a multiple of 16 x G, a layer that is not deformable has ``mask_en`` or ``offset_src_mem`` set, or a layer that is neither deformable nor a convolution with ``out_offsets`` has a nonzero ``offset_groups_log2``
   * - 0x07
     - ``ErrTileShape``
     - a layer other than ROI alignment has ``tile_w`` or ``tile_h`` 0 or ``tile_w`` x ``tile_h`` above 128, a deformable layer has ``tile_w`` x ``tile_h`` x G above 128, a pooled direction has an odd tile size, an attention layer has ``tile_h`` other than 1, or an ROI-alignment layer has ``tile_h`` 0 or ``tile_h`` x ``out_w`` above 128
   * - 0x0E
     - ``ErrPool``
     - pooling with an odd ``out_w`` (1 x 2 and 2 x 2) or an odd ``out_h`` (2 x 1 and 2 x 2), or pooling together with ``out_offsets``
   * - 0x0F
     - ``ErrClip``
     - ``clip_min`` is greater than ``clip_max``
   * - 0x11
     - ``ErrOutputMode``
     - ``out_offsets`` is set on a layer that is not a convolution, or ``out_offsets`` is set and ``out_c`` is not 27 x G
   * - 0x0A
     - ``ErrAlign``
     - ``wgt_base`` is not a multiple of 32, ``par_base`` is not a multiple of 16, a deformable layer with fused offsets has ``ofs_wgt_base`` not a multiple of 32 or ``ofs_par_base`` not a multiple of 16, an attention layer has ``in_base`` not a multiple of 128, ``ofs_base`` or ``ofs_pixel_stride`` not a multiple of 8 or ``ofs_wgt_base`` not a multiple of 4, or an ROI-alignment layer has ``ofs_base`` not a multiple of 32
   * - 0x0B
     - ``ErrDeformLayout``
     - a deformable layer has ``in_pixel_stride`` other than 16, or ``in_base``, ``in_row_stride`` or ``in_group_stride`` not a multiple of 16
   * - 0x0C
     - ``ErrDeformPad``
     - a deformable layer has a nonzero ``pad_value``
   * - 0x15
     - ``ErrAttnLayout``
     - a used level has a base, row stride or group stride that is not a multiple of 16, a width or height of 0, or a reserved bit of its level table entry set
   * - 0x16
     - ``ErrAttnWindow``
     - a used level's window does not lie inside the level (below), or is empty and has a nonzero width, height or origin
   * - 0x17
     - ``ErrAttnWindowFit``
     - the windows of the used levels do not fit one activation buffer (below)
   * - 0x18
     - ``ErrAttnRecords``
     - the records and reference points of one tile do not fit half the offset buffer (below)
   * - 0x1B
     - ``ErrRoiLayout``
     - an ROI-alignment layer has ``in_pixel_stride`` other than 16, or ``in_base``, ``in_row_stride`` or ``in_group_stride`` not a multiple of 16
   * - 0x08
     - ``ErrTileFit``
     - a layer other than attention sampling or ROI alignment has a tile whose input window does not fit one activation buffer (below)

The input window of a tile is ``window_w`` = (``tile_w`` - 1) x ``stride_w`` + (``kernel_w`` - 1) x ``dil_w`` + 1 columns by ``window_h`` rows, defined the same way, plus 2 x ``margin`` in each direction for a deformable layer. The window fits when ceil(``window_h`` / 2) x ceil(``window_w`` / 2) is at most 1024, or at most 512 with INT4 weights.

A window of a level is empty when its width or height is 0. A window that is not empty lies inside its level when origin x + width <= W, origin y + height <= H, and its width and height are at most 256. The windows fit when the sum over the used levels of ceil(height / 2) x ceil(width / 2) is at most 1024, where an empty window counts 0. The records and reference points of a tile fit when ceil(``tile_w`` x L x P / 2) + ceil(``tile_w`` / 4) is at most 256.

The records of an ROI-alignment layer are not part of the descriptor. Each is checked when it arrives during the layer, by the rules in `ROI records`_.

The deformable rules exist because of how the block samples its input. A deformable input must have a zero input zero point, because a masked or partly outside sample scales the zero point with the mask and the corner weights, and no bias can correct that. The pad value must therefore be 0. Samples near the edge of the on-chip window are read from memory as 32-byte lines of two horizontally adjacent pixels, so the input must be stored with a 16-byte pixel stride and 16-byte alignment.

Memory formats
--------------

Activation tensors
~~~~~~~~~~~~~~~~~~

Activations are INT8. A tensor of W x H pixels and C channels is divided into ceil(C / 16) channel groups of 16 channels. The element of pixel (x, y) and group g holds channels 16g to 16g + 15, one byte each in channel order, and starts at byte address base + x x ``pixel_stride`` + y x ``row_stride`` + g x ``group_stride``. The last group holds C - 16 x (ceil(C / 16) - 1) channels, so its element is shorter than 16 bytes when C is not a multiple of 16. Elements may start at any byte address.

With these strides one format covers channel-group planar tensors (pixel stride 16, row stride 16W, group stride 16WH) and interleaved ones (pixel stride C, row stride CW, group stride 16). A matrix of M rows and K columns is a tensor of M x 1 pixels with K channels (pixel stride K, group stride 16).

The block writes exactly the bytes of the output tensor's elements. Bytes between elements are not written. Every 16-byte beat that the block reads holds at least one byte of a descriptor of the ring or of a level table, codebook, ROI table, tensor, weight, parameter, offset, record or reference-point array that a descriptor names, so no read touches a 16-byte unit outside them. The bytes of a tensor are those of its elements. Output elements must not overlap each other or the layer's inputs.

Weights
~~~~~~~

Weights of convolution, deformable convolution and matrix-multiply layers are stored as blocks of 512 bytes from ``wgt_base``. Output channels are taken in output groups of 32 (og = 0 to ceil(``out_c`` / 32) - 1). Input channels are taken in input blocks of 16 channels with INT8 weights and 32 channels with INT4 weights (ib = 0 to ceil(``in_c`` / 16) - 1, or ceil(``in_c`` / 32) - 1). Taps are numbered t = ky x ``kernel_w`` + kx. The block for (og, ib, t) is at

   ``wgt_base`` + 512 x ((og x IB + ib) x T + t)

where IB is the number of input blocks and T = ``kernel_h`` x ``kernel_w``.

An INT8 block is 16 rows of 32 bytes. Byte 32r + c holds the weight from input channel 16 ib + r to output channel 32 og + c.

An INT4 block is 16 rows of 32 bytes. Byte 32r + c holds two signed 4-bit weights to output channel 32 og + c: the low nibble is the weight from input channel 32 ib + r and the high nibble the weight from input channel 32 ib + 16 + r.

Weights from input channels at or beyond ``in_c`` and weights to output channels at or beyond ``out_c`` must be zero. Results are undefined otherwise.

Depthwise weights are 16 bytes per channel group and tap: the weight of channel 16g + i at tap t is byte (g x T + t) x 16 + i from ``wgt_base``.

The fused offset convolution of a deformable layer has its own weights at ``ofs_wgt_base`` in the same layout, with 27 x G output channels, the layer's ``in_c`` input channels, the layer's weight width and a 3 x 3 kernel. They are INT8 or INT4 as ``wgt_int4`` selects and never take a codebook.

Codebook weights
~~~~~~~~~~~~~~~~

A layer whose ``codebook`` field is 1 or 2 stores each weight as an unsigned index into a codebook of 16 signed bytes, 4 bits wide for field 1 and 2 bits wide for field 2. The codebook is 16 bytes at ``codebook_base``, a multiple of 16, and entry i is the byte at ``codebook_base`` + i. With 2-bit indices only entries 0 to 3 are used, and bytes 4 to 15 are read and ignored. A weight's value is the entry that its index selects (see `Arithmetic`_).

Convolution (also with ``out_offsets``), depthwise convolution, the main weights of a deformable convolution at ``wgt_base`` and matrix multiply accept a codebook. Codebook weights decode to INT8, so input blocks have 16 channels and IB = ceil(``in_c`` / 16). The fused offset convolution of a deformable layer keeps its plain INT8 weights at ``ofs_wgt_base``.

Blocks keep the order and addressing of INT8 blocks with B bytes per block, where B is 256 with 4-bit and 128 with 2-bit indices. The block for (og, ib, t) is at

   ``wgt_base`` + B x ((og x IB + ib) x T + t).

The weight that an INT8 block holds at byte n = 32r + c, from input channel 16 ib + r to output channel 32 og + c, has its index in field n of the block, with fields numbered from the low bits of byte 0 upward. With 4-bit indices field n is the low nibble of byte n / 2 for even n and its high nibble for odd n. With 2-bit indices field n is the two bits of byte n / 4 that start at bit 2 x (n mod 4).

Depthwise weights take E bytes per channel group and tap, with E = 8 for 4-bit and 4 for 2-bit indices. The index of channel 16g + i at tap t is field i of the E bytes at ``wgt_base`` + E x (g x T + t), with the fields numbered as above.

Weights from input channels at or beyond ``in_c`` and weights to output channels at or beyond ``out_c`` must have indices whose entry is zero. Results are undefined otherwise.

The codebook is read with its descriptor, as one read of one beat from ``codebook_base`` with bits 3:0 cleared, after the descriptor's own read and before the next descriptor's, whenever the descriptor's ``opcode`` is 0 to 3 and its ``codebook`` field is 1 or 2. It is therefore read before the descriptor is checked, also when the descriptor then fails a rule, and before earlier descriptors complete even when ``fence`` is set. No other descriptor causes a codebook read. Software must not change a codebook between the doorbell and the completion of the descriptors that name it, and no descriptor may write it.

Post-processing parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each output channel c has 8 bytes at ``par_base`` + 8c: bytes 0 to 3 are the signed 32-bit bias, bytes 4 and 5 the unsigned 16-bit multiplier, byte 6 the shift (0 to 63) and byte 7 is ignored. Parameters exist for ceil(``out_c`` / 32) x 32 channels, and those of channels at or beyond ``out_c`` are read but unused. The fused offset convolution uses parameters at ``ofs_par_base`` in the same format.

Offsets and masks
~~~~~~~~~~~~~~~~~

Offsets and masks of one output pixel and offset group form a record of 48 bytes. For tap t (0 to 8), bytes 4t and 4t + 1 hold the vertical offset dy and bytes 4t + 2 and 4t + 3 the horizontal offset dx, each a signed 16-bit little-endian value in Q10.6 format (the value in pixels is the integer divided by 64). Byte 36 + t holds the tap's mask, an unsigned value m that stands for m / 256. Bytes 45 to 47 are zero. The record of output pixel (x, y) and group g is at ``ofs_base`` + x x ``ofs_pixel_stride`` + y x ``ofs_row_stride`` + 48g.

Attention level table
~~~~~~~~~~~~~~~~~~~~~

The level table is 128 bytes at ``in_base``, 32 bytes for each level l = 0 to 3 at ``in_base`` + 32l. Only the entries of the used levels are checked and used, and the others are read and ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents
   * - 0, 1
     - Base address of the level's tensor. Bits 7:0 of word 1 are address bits 39:32 and bits 31:8 are reserved
   * - 2
     - Row stride in bytes
   * - 3
     - Group stride in bytes
   * - 4
     - Bits 11:0 width W, bits 27:16 height H
   * - 5
     - Bits 11:0 window origin x, bits 27:16 window origin y
   * - 6
     - Bits 11:0 window width, bits 27:16 window height
   * - 7
     - Reserved

Level l is an activation tensor of W x H pixels and C channels with pixel stride 16 (channel-group planar). The window is the part of the level that the block holds on chip. It affects performance only: a point whose corners leave the window is read from memory. An empty window leaves the whole level to such reads.

Attention records and reference points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference point of query q is 4 bytes at ``ofs_wgt_base`` + 4q: bytes 0 and 1 hold rx and bytes 2 and 3 hold ry, unsigned 16-bit little-endian values that stand for rx / 65536 of each level's width and ry / 65536 of its height.

The attention record of query q and head h holds the L x P points of the query and head, 8 bytes each, and is at ``ofs_base`` + h x ``ofs_pixel_stride`` + 8 x L x P x q. Point k = l x P + p, point p on level l, takes bytes 8k to 8k + 7 of the record: bytes 0 and 1 hold dy and bytes 2 and 3 hold dx, signed 16-bit little-endian values in Q10.6 pixels of level l, byte 4 holds the attention weight a, an unsigned value that stands for a / 256, and bytes 5 to 7 are ignored.

The output element of query (ox, oy) and channel group g is 16 bytes at ``out_base`` + ox x ``out_pixel_stride`` + oy x ``out_row_stride`` + g x ``out_group_stride``.

ROI records
~~~~~~~~~~~

The ROI table holds one record of 32 bytes per ROI, and the record of ROI r is at ``ofs_base`` + 32r. Its coordinates are signed 32-bit little-endian values in Q16.16 pixels of the map (the value in pixels is the integer divided by 65536). Pixel centres lie at integer coordinates, so x = 0 is the centre of column 0 and y = 0 the centre of row 0.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bytes
     - Contents
   * - 0 to 3
     - P0x, x of sample (0, 0) of bin (0, 0)
   * - 4 to 7
     - P0y, y of the same sample
   * - 8 to 11
     - ux, x step from a sample to the next one along a bin row
   * - 12 to 15
     - uy, y step of the same move
   * - 16 to 19
     - vx, x step from a sample to the next one down a bin column
   * - 20 to 23
     - vy, y step of the same move
   * - 24 to 27
     - Bits 11:0 window origin x, bits 23:12 window origin y, bits 31:24 w_r
   * - 28 to 31
     - Bits 11:0 window width, bits 23:12 window height, bits 31:24 reserved

Sample (a, b) of bin (j, i) lies at P0 + (j x s + b) x u + (i x s + a) x v (see `ROI alignment`_). Software folds the rotation, the bin size divided by s and any half-pixel alignment of its framework into P0, u and v. w_r, from 0 to ``out_w``, is the number of bins of each row that are sampled. The bins from column w_r on are zero before requantization.

The window is the part of the map that the block holds on chip for the ROI, with origin and size in pixels. It affects performance only: a sample whose corners leave the window is read from memory, and an empty window (width or height 0) leaves the whole ROI to such reads.

A record fails with ``ErrRoiRecord`` (0x1C) when any of the following holds:

- a reserved bit is set;
- w_r is above ``out_w``;
- the window is not empty and origin x + width is above W, origin y + height is above H, or the width or height is above 256;
- the window is empty and its origin, width and height are not all 0;
- ceil(height / 2) x ceil(width / 2) is above 1024, so one channel group of the window does not fit one activation buffer.

The ROI table is an input of the layer. No output element may overlap it, and software must not change it between the doorbell and the completion of the descriptor.

The output element of ROI r, bin (j, i) and channel group g is 16 bytes at ``out_base`` + r x ``roi_stride`` + j x ``out_pixel_stride`` + i x ``out_row_stride`` + g x ``out_group_stride``.

Arithmetic
----------

All arithmetic below is exact integer arithmetic on unbounded integers unless a width is named. Division by a power of two written as >> is an arithmetic shift, that is, rounding toward minus infinity. clamp(v, a, b) is min(max(v, a), b).

Sampling positions
~~~~~~~~~~~~~~~~~~

Output pixel (ox, oy) and tap (kx, ky) sample the input at

   py = oy x ``stride_h`` - ``pad_top`` + ky x ``dil_h``,  px = ox x ``stride_w`` - ``pad_left`` + kx x ``dil_w``.

A position is inside the image when 0 <= px < ``in_w`` and 0 <= py < ``in_h``.

In convolution, depthwise and matrix-multiply layers the sample of channel c at a position inside the image is the input element's byte for c. At a position outside the image every channel has the value ``pad_value``.

Convolution and matrix multiply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For output pixel (ox, oy) and output channel n,

   acc = sum over taps t and input channels c of sample(c, t) x w(c, n, t)

where the products of an INT8 sample and an INT8 or INT4 weight are exact and the sum is taken modulo 2^32 as a signed 32-bit value. A matrix multiply is a 1 x 1 convolution.

In a layer with a codebook, every weight w that is stored as an index, in this and every other mode that accepts a codebook, is exactly the codebook entry that the index selects (see `Codebook weights`_). The layer is otherwise computed as an INT8 layer with these weights.

Depthwise convolution
~~~~~~~~~~~~~~~~~~~~~

For output channel n, acc = sum over taps t of sample(n, t) x w(n, t), modulo 2^32.

Deformable convolution
~~~~~~~~~~~~~~~~~~~~~~

The input channels are split into G offset groups of ``in_c`` / G channels. Channel c belongs to group g = c / (``in_c`` / G). For output pixel (ox, oy), tap t = (ky, kx) and group g, the record gives dy, dx and m. The fractional position in units of 1/64 pixel is

   Py = 64 x py + dy,  Px = 64 x px + dx

with py and px as above. Then y0 = Py >> 6, x0 = Px >> 6, fy = Py - 64 y0 and fx = Px - 64 x0 (0 to 63). The four corners are (y0, x0), (y0, x0 + 1), (y0 + 1, x0) and (y0 + 1, x0 + 1), named 00, 01, 10 and 11, with the weights

   w00 = (64 - fx)(64 - fy),  w01 = fx (64 - fy),  w10 = (64 - fx) fy,  w11 = fx fy.

The weight of a corner outside the image is replaced by 0. With the scale s = m when ``mask_en`` is set and s = 256 otherwise, each weight becomes w' = (w x s + 128) >> 8. The sample of channel c is

   sample(c, t) = clamp((sum over corners of value(c, corner) x w' + 2048) >> 12, -128, 127)

where value(c, corner) is the input byte of channel c at the corner (0 for a corner outside the image). The accumulation over taps and channels is the same as in a convolution.

Offsets and masks come from the record in memory when ``offset_src_mem`` is set. Otherwise they are computed by the fused offset convolution: a 3 x 3 convolution over the same input, with the layer's stride, dilation and padding (padding value 0), ``ofs_wgt_base`` and ``ofs_par_base``, whose output channel k = 27g + j gives, for group g, the dy of tap j / 2 when j < 18 is even, the dx of tap (j - 1) / 2 when j < 18 is odd, and the mask of tap j - 18 when j >= 18. Its values are converted as in `Offset output`_.

The block holds the records of one output tile, at most 128 (``tile_w`` x ``tile_h`` x G, see ``ErrTileShape``), in an 8 KiB offset buffer of 64 bytes per record: the 48 bytes of the record and a second copy of its last 16 bytes, so that a tap's offsets and mask are read in one cycle. Records are loaded, or predicted by the fused offset convolution, once per tile, and the buffer is released after the tile's last deformable read.

Attention sampling
~~~~~~~~~~~~~~~~~~

For query q, head h and point k = l x P + p, the record gives dy, dx and a, and the reference point rx and ry. With W and H the width and height of level l, the position in units of 1/64 pixel is

   Px = ((rx x W + 512) >> 10) - 32 + dx,  Py = ((ry x H + 512) >> 10) - 32 + dy,

which rounds the reference point to the nearest 1/64 pixel, ties upward, and places pixel centres at integer positions. From Px and Py, the corners (y0, x0) to (y0 + 1, x0 + 1), the fractions fy and fx and the corner weights w are formed as in `Deformable convolution`_, and a corner outside 0 <= x < W, 0 <= y < H has weight 0. Each weight becomes

   w' = (w x a + 128) >> 8.

For channel c of channel group g, with g in head h = g / (D / 16), the points are summed before one rounding:

   sample(c) = clamp((sum over the L x P points and their corners of value(c, l, corner) x w' + 2048) >> 12, -128, 127)

where value(c, l, corner) is the byte of channel c of level l at the corner (0 for a corner outside the level). Every point takes this path, so a point at an integer position is still scaled by a, and a point wholly outside its level adds 0.

The layer then computes acc = sample(c) for output channel n = c, as a depthwise layer of one tap with weight 1 would, and requantizes it as below. The output is a tensor of the queries with C channels.

ROI alignment
~~~~~~~~~~~~~

For ROI r, bin (j, i) with 0 <= j < ``out_w`` and 0 <= i < ``out_h``, and sample (a, b) with 0 <= a, b < s, the record gives the exact position of the sample in Q16.16 pixels

   X = P0x + (j x s + b) x ux + (i x s + a) x vx,  Y = P0y + (j x s + b) x uy + (i x s + a) x vy,

which is rounded to the nearest 1/64 pixel, ties upward:

   Px = (X + 512) >> 10,  Py = (Y + 512) >> 10.

A position less than one pixel outside the map is then moved onto its edge, as by the border rule of RoIAlign:

   Px = 0 when -64 <= Px < 0,  Px = 64 x (W - 1) when 64 x (W - 1) < Px <= 64 x W,

and Py likewise with H. Other positions are unchanged. From Px and Py, the corners (y0, x0) to (y0 + 1, x0 + 1), the fractions fy and fx and the corner weights w are formed as in `Deformable convolution`_, and a corner outside 0 <= x < W, 0 <= y < H has weight 0. Each weight is scaled by the constant A = 256 / s^2, which is 256, 64 or 16 for s = 1, 2 or 4:

   w' = (w x A + 128) >> 8.

A sample beyond the border region on either axis (Px < -64, Px > 64 x W, Py < -64 or Py > 64 x H) has both corners of that axis outside the map and adds 0, however far outside it lies. X and Y are exact, so no position wraps back into the map.

For channel c of channel group g and a bin with j < w_r, the s x s samples are summed before one rounding:

   sample(c) = clamp((sum over the s x s samples and their corners of value(c, corner) x w' + 2048) >> 12, -128, 127)

where value(c, corner) is the map's byte of channel c at the corner (0 for a corner outside the map). A bin with j >= w_r has sample(c) = 0.

The layer then computes acc = sample(c) for output channel n = c, as in attention sampling, and requantizes it as below, so a bin past w_r takes the requantized value of 0. There is no pooling. The output of ROI r is a tensor of ``out_w`` x ``out_h`` bins with C channels (see `ROI records`_).

Requantization
~~~~~~~~~~~~~~

Each accumulated value acc of output channel n is converted with its channel's bias b, multiplier M and shift s:

   v = (acc + b) modulo 2^32, as a signed 32-bit value

   p = v x M

   r = p when s = 0, otherwise r = (p + 2^(s - 1)) >> s

   q = r + ``out_zero_point``

   low = max(``clip_min``, ``out_zero_point``) when ``relu`` is set, otherwise ``clip_min``

   out = clamp(q, low, ``clip_max``)

The result is a signed byte.

Pooling
~~~~~~~

With pooling, each pooled output pixel is the maximum of the requantized values of the 2 (1 x 2 or 2 x 1) or 4 (2 x 2) output pixels that it covers, channel by channel. The pooled tensor has ``out_w`` / 2 columns (1 x 2 and 2 x 2) and ``out_h`` / 2 rows (2 x 1 and 2 x 2), and it is written at ``out_base`` with the output strides.

Offset output
~~~~~~~~~~~~~

A convolution with ``out_offsets`` set, and the fused offset convolution of a deformable layer, convert each output channel's r (computed as in `Requantization`_, without zero point, ReLU or clip) to

   offset = clamp(r, -32768, 32767)

for offset channels, and to mask = sigmoid(clamp(r, -32768, 32767)) for mask channels. A convolution with ``out_offsets`` writes, for every output pixel and group, the 48-byte record at ``ofs_base`` with the offset strides, including its three zero bytes. Output channel k = 27g + j fills the record of group g as the fused offset convolution's channel does. It writes nothing at ``out_base``.

sigmoid(x) is a piecewise-linear function over 64 segments of 16 input units (0.25 in Q10.6). With the knots K below,

   sigmoid(x) = 0 when x < -512,  255 when x >= 512,

   otherwise, with i = (x + 512) >> 4 and u = (x + 512) - 16i,  sigmoid(x) = K[i] + (((K[i + 1] - K[i]) x u + 8) >> 4).

K[j] for j = 0 to 64 is min(255, floor(256 / (1 + e^(8 - j / 4)) + 0.5)):

.. code-block:: text

     0   0   0   0   0   0   0   0   1   1   1   1   2   2   3   4
     5   6   8  10  12  15  19  24  31  38  47  57  69  82  97 112
   128 144 159 174 187 199 209 218 225 232 237 241 244 246 248 250
   251 252 253 254 254 255 255 255 255 255 255 255 255 255 255 255
   255

Errors
------

Every error in this section is recorded in the registers of the client that owns the block, and it halts that client alone (see `Errors and abort with two clients`_). A refused ``RING_TAIL`` write is recorded for the client whose register was written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Invalid descriptor
     - Once every earlier descriptor has completed, the error code and the descriptor's index are recorded, ``INT_STATUS.ERROR`` and ``STATUS.HALTED`` are set, and no further descriptor starts. ``RING_HEAD`` stays at the invalid descriptor.
   * - Record of ROI r fails a rule of `ROI records`_
     - The layer stops before ROI r. Once every earlier descriptor has completed and every write of ROIs 0 to r - 1 has received its response, code 0x1C, the descriptor's index and r are recorded in ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ROI``, ``INT_STATUS.ERROR`` and ``STATUS.HALTED`` are set, and no further descriptor starts. ``RING_HEAD`` stays at the descriptor. Nothing of ROI r or a later ROI is read or written, except that the records of ROIs r + 1 and r + 2 may have been read. An AXI error or an uncorrectable scratchpad error that occurs before the record error is recorded, also an AXI error on the read of a later record, is handled as below and recorded instead of it.
   * - AXI error on a read or write, including the read of a level table, a codebook or an ROI record
     - The data of the failing response is discarded and the block issues no new request (a request whose ``axi_arvalid_o`` or ``axi_awvalid_o`` rises later than two cycles after the failing response's handshake is an error, and a request already presented completes its handshake). Every outstanding read is taken and its data discarded, every issued write burst is completed with strobes off for data not yet produced, and every write response is taken. Then all engines, queues and buffers are cleared. Code 0x20 (read) or 0x21 (write) and the index of the oldest descriptor not yet completed are recorded, ``INT_STATUS.ERROR`` and ``STATUS.HALTED`` are set. ``RING_HEAD`` stays at that descriptor.
   * - Uncorrectable error in a scratchpad read issued outside a drain (see `Scratchpad ECC`_)
     - Handled as an AXI read error: no new request, with the same bound counted from the cycle in which ``ecc_ue_o`` is high, the same drain and clear, code 0x23 (activation scratchpad) or 0x24 (weight scratchpad) and the index of the oldest descriptor not yet completed are recorded, ``INT_STATUS.ERROR`` and ``STATUS.HALTED`` are set, and ``RING_HEAD`` stays at that descriptor. The drain starts before the tile that read the word can be post-processed, so no byte computed from the word is written with its strobe on. ``ECC_STATUS``, ``ECC_UE_LOC`` and ``ecc_ue_o`` report the error.
   * - Uncorrectable error in a scratchpad read issued during an abort or error drain
     - Reported in ``ECC_STATUS`` and ``ECC_UE_LOC`` and on ``ecc_ue_o`` only. No code is recorded, ``INT_STATUS.ERROR`` is not set, no drain starts and the block does not halt.
   * - ``RING_TAIL`` write at or beyond the entry count
     - The write is refused with ``apb_pslverr_o``, ``RING_TAIL`` keeps its value, code 0x30 is recorded with ``ERR_INDEX`` set to the refused value and ``INT_STATUS.ERROR`` is set. The block does not halt.

Writing 1 to ``CTRL.ERR_CLR`` clears ``STATUS.HALTED``, ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ROI``. It does not clear ``INT_STATUS.ERROR``. Processing then resumes at ``RING_HEAD``, so an invalid descriptor is fetched and checked again, and a descriptor stopped by a record error runs again from ROI 0. A layer reads only scratchpad words that its own loads have written, so after an uncorrectable error the resumed descriptor's loads write the word again with a correct codeword before it is read. A permanent fault in the word gives the same error again. Software can also write ``RING_SIZE`` or the ring base while the block is not busy, to set up a new ring. Such a write does not clear ``STATUS.HALTED``, so the new ring starts only after ``ERR_CLR``. An ``ERR_CLR`` while not halted only clears ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ROI``.

The output memory of a descriptor that did not complete is undefined, within the bytes of its output tensor. The one exception is a record error, after which the outputs of the ROIs before the failing one are complete.

Abort
-----

Writing 1 to ``CTRL.ABORT`` sets ``STATUS.ABORTING``. The block issues no new request (a request whose ``axi_arvalid_o`` or ``axi_awvalid_o`` rises later than two cycles after the write's access phase is an error, and a request already presented completes its handshake), takes every outstanding read and discards its data, completes every issued write burst with strobes off for data not yet produced, and takes every write response. It then clears all engines, queues and buffers, sets ``RING_TAIL`` equal to ``RING_HEAD``, clears ``STATUS.ABORTING`` and sets ``INT_STATUS.ABORTED``. ``RING_HEAD`` stays at the oldest descriptor that had not completed. Descriptors that completed before the abort are not affected.

An abort while the block is idle completes in a few cycles with the same register effects. An abort during an error drain completes with that drain, and the error stays recorded and the block stays halted. An abort while halted clears nothing of the error state. Further ``ABORT`` writes while ``STATUS.ABORTING`` is set have no effect, except one in the cycle in which the drain finishes, which starts a second drain (see `Concurrent requests`_).

This section describes an abort of the client that owns the block. An abort of the other client drains nothing and completes in the cycle after the write (see `Errors and abort with two clients`_).

Two clients
-----------

Two software clients share the block, for example a safety-rated domain and an infotainment domain of the SoC. Each has its own ring, doorbell, client registers and interrupt. One client at a time owns the command processor, that is its descriptor fetch, decode, layer walker, instruction queues and buffer scoreboard. The compute pipeline and the DMA hold no client state, because only the owner ever has work in flight. While one client alone is busy the block behaves as the single-client block of release 1.0, with its descriptors prefetched and its layers overlapped. A client of higher priority can take the block from the other at the next unit boundary of the running layer. The cut layer's position is then kept as its client's context, and the layer later resumes from there and is not restarted.

Work and ownership
~~~~~~~~~~~~~~~~~~

A client has work when it is neither halted nor aborting and either holds a context or has ``ENABLE`` set and a ring that holds a descriptor (``RING_HEAD`` not equal to ``RING_TAIL``). A client's priority is high when its bit of ``CLIENT_CTRL`` is set and normal otherwise.

When no client owns the block, the block grants it to a client with work: the one of higher priority, and client 0 when both have the same priority. No client is granted while ``STATUS.ECC_INIT`` is set. The new owner's fetch starts at its ``RING_HEAD``. The block has no owner after reset and after every abort or error drain.

The owner yields the block to the other client when the other client has work and one of the following holds:

- the owner has no work;
- the other client has strictly higher priority;
- both have the same priority, and the owner has started or resumed at least one layer since it was granted the block.

Clients of equal priority therefore alternate, one layer each, while both have work. A client that waits for the block is served by the host interface as usual: its doorbells are accepted, and its registers can be read and written.

Switching clients
~~~~~~~~~~~~~~~~~

From the cycle in which the owner yields, no new layer of the owner starts and no new descriptor read is issued, while the layers that have started go on. When ``CLIENT_CTRL.PREEMPT`` is set and the other client has strictly higher priority, the layer that the walker is in is cut at its next unit boundary (see `Unit boundaries`_). Otherwise it runs to its end.

The block then waits for idle, which is reached when the walker has stopped, at the end of its layer or at a cut, every instruction that it has emitted has completed, every store has its write response, and no AXI transaction is outstanding, including the reads of descriptors, level tables, codebooks and ROI records. Layers of the owner that complete during the wait advance ``RING_HEAD`` and raise ``DONE`` as usual. A switch clear follows. It returns fetch, decode, the walker, the queues and the scoreboard to their reset state, as the clear after an abort does, but it changes no status bit, raises no event and sets no interrupt. Descriptors of the owner that were fetched or decoded but had not started are dropped and are fetched again when the owner next holds the block.

After the clear, the block passes to the other client if it has work, stays with the owner if the owner has work, and otherwise has no owner. A switch that has begun completes unless an error or an abort of the owner ends it (see `Errors and abort with two clients`_). Doorbells, ``ENABLE`` writes and ``CLIENT_CTRL`` writes during the wait do not stop it. The cut request follows ``CLIENT_CTRL`` until the walker reaches a boundary. When the condition for a cut ceases before then, the layer runs to its end, and when it arises during a wait that began for another reason, the layer is cut at its next boundary.

Unit boundaries
~~~~~~~~~~~~~~~

A layer is cut only between two of its units.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Mode
     - Unit
   * - Convolution with INT8, INT4 or codebook weights, also with offset output, depthwise convolution, matrix multiply
     - One output tile with all its output-channel groups
   * - Deformable convolution, with fused offsets or offsets from memory
     - One output tile with both its phases
   * - Attention sampling
     - One query tile of one channel group, so the change from one channel group to the next is a boundary too
   * - ROI alignment
     - One ROI with all its channel groups and tiles

The walker checks the cut request at each boundary, after the last instruction of one unit has been accepted and before the first instruction of the next. It cuts there when the layer has a next unit and at least one unit has been emitted since the layer started or resumed. It then emits nothing more of the layer and becomes idle. A layer with no boundary left is not cut and ends normally. Because every resumed layer emits at least one unit before it can be cut again, every layer makes progress under any pattern of doorbells and priority changes.

The walker emits some loads of the next unit before that unit's boundary: the next ROI's window in ROI alignment and the next channel group's windows in attention sampling. Such loads complete during the wait for idle, and the switch clear discards the data that they brought, so they are read again when the layer resumes.

Context and resume
~~~~~~~~~~~~~~~~~~

When a layer is cut, its client holds a context, which records the position of the first unit that was not emitted. The position is internal and cannot be read by software. ``STATUS.PREEMPTED`` reads 1 while the context is held. Each client has one context, so after priority changes both clients can hold one at the same time. ``RING_HEAD`` stays at the cut descriptor, because every older descriptor of the client has completed during the wait for idle, and the cut raises no ``DONE``.

When the client next holds the block, its fetch starts at ``RING_HEAD``, and the cut descriptor is fetched, decoded and checked again, with its level table, codebook and ROI records. The first layer of the client that starts is started at the saved position, and the context is cleared in that cycle. The resumed layer loads what its remaining units need as a layer start does: the level-table and codebook entries, the saved unit's own windows (the output tile's window, the saved channel group's windows, or the saved ROI's window) and, in ROI alignment, the records from the saved ROI on. It then continues as a layer that was never cut. A resumed layer starts even while its client's ``ENABLE`` is clear. ``RING_HEAD`` advances past the descriptor, and ``DONE`` is set if ``irq_en`` is set, once, when the last store of the layer has its write response.

Nothing that was emitted before a cut is discarded, and the resume starts at the first unit that was not emitted, so every output tile of a cut layer is stored once. A descriptor, its level table, codebook and ROI records must stay unchanged until the descriptor completes, as for every descriptor, because a resume reads them again.

Errors and abort with two clients
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the owner has work in flight, so every error except a refused ``RING_TAIL`` write is an error of the owner.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Any error of the owner: an AXI read or write error, an uncorrectable read of either scratchpad, or an invalid descriptor, level table, codebook or ROI record, also during a wait for idle
     - The drain of `Errors`_ runs. The code, the index (the owner's ``RING_HEAD``) and the ROI are recorded in the owner's registers, its ``INT_STATUS.ERROR`` is set, and it halts until its own ``ERR_CLR``. Its context, if any, is cleared, so after ``ERR_CLR`` the layer starts again at ``RING_HEAD`` from its first unit. A switch under way is abandoned. After the drain the block has no owner, and the other client is granted if it has work. The block as a whole never halts.
   * - Abort of the owner, also during a wait for idle
     - The drain of `Abort`_ runs. The owner's context is cleared, its ``RING_TAIL`` is set to its ``RING_HEAD``, its ``STATUS.ABORTING`` clears and its ``INT_STATUS.ABORTED`` is set. A switch under way is abandoned. After the drain the block has no owner, and the other client is granted if it has work.
   * - Abort of a client that does not own the block, whether it waits, holds a context or is idle
     - Nothing is drained, because none of its work is in flight, and the owner is not disturbed. The client's context is cleared, its ``RING_TAIL`` is set to its ``RING_HEAD`` and its ``INT_STATUS.ABORTED`` is set in the cycle after the write's access phase. An APB read whose setup phase is in the second cycle after that access phase or later sees these values and ``STATUS.ABORTING`` clear. An error state of the client is kept, as in `Abort`_.
   * - ``ENABLE`` cleared
     - No new descriptor of that client starts. A started layer, running or cut, completes, so a client that holds a context resumes while disabled.
   * - ``ERR_CLR`` of a halted client
     - The client's error state clears. It then has work when it is enabled and its ring holds a descriptor, and it is granted or waits by the rules of `Work and ownership`_.
   * - ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` written
     - Accepted only while that client is not busy, and a context keeps it busy, so the write never meets a cut layer. The write sets that client's ``RING_HEAD``, ``RING_TAIL`` and fetch index to 0 and changes nothing else. The owner's fetch, decode, prefetched descriptors and outstanding reads are reset only by a switch clear and by drains.
   * - ``RING_TAIL`` write
     - A doorbell of its client at any time, as in `Descriptor ring`_. It can give its client work and so start a grant or a yield.
   * - Reset
     - Both contexts are cleared and everything else is as in `Reset`_. The scratchpad initialization holds both clients, and no client is granted before it ends.

Results with two clients
~~~~~~~~~~~~~~~~~~~~~~~~

The two clients' memory must be kept apart: no descriptor of one client may write memory that a descriptor of the other client reads or writes. This is an integration rule for the software of the two domains. With it, each client's output memory image, the values and the sequence of events of its client registers, and its interrupt are those of its ring run alone on the block, with the other client idle.

The following depend on timing and are not predicted by a transaction-level model: which client's layer runs when, the order of the two clients' events relative to each other, where a layer is cut and ``STATUS.PREEMPTED``, the reads that a switch repeats (descriptors, level tables, codebooks, ROI records and windows), and the performance counters, which count the cycles of both clients together.

Preemption latency and resume cost
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block cuts the running layer at the next unit boundary that the walker reaches. The walker runs at most one unit ahead of the array, so a waiting client of higher priority waits at most for the rest of the unit that the walker is in, for the unit before it when the array is still computing that one, and for the wait for idle (the post-processing, stores and write responses of the last unit) and the switch clear, before its first descriptor fetch.

The design has two targets for this, measured by ``perf_preempt_latency`` and ``perf_client_switch`` in ``make test-top-long`` on the deformable target layer (64 to 64 channels with mask, offsets within plus or minus 4 pixels, memory latency 200 cycles) run by the client of normal priority:

- Preemption latency: the first descriptor fetch request of the client of high priority follows the access phase of the write of its ``RING_TAIL`` by at most 32,000 cycles, for doorbells at eight or more points spread over the layer's tiles. The worst and the mean are reported.
- Resume cost: at most 4,000 cycles per preemption. The cost is the layer's cycles from its first descriptor fetch request to the rising edge of its client's interrupt, less the cycles from each first descriptor fetch request of the other client to the next descriptor fetch request of the cut client, less the layer's cycles when it runs without preemption, divided by the number of preemptions.

Scratchpad ECC
--------------

Every 64 data bits of the activation and weight scratchpads are stored with 8 check bits of a Hsiao single-error-correcting, double-error-detecting code (72, 64). Every read that the block issues to a scratchpad is checked in the cycle in which its data is used. A single-bit error is corrected there, and the layer continues with exactly the data that was written and no added cycle. An uncorrectable error is handled as an AXI read error, and the drain starts before anything computed from the word can be written to memory. The word in the scratchpad is never rewritten by the check, and there is no scrubbing. No other on-chip memory is protected (see `Unprotected memories`_).

Code
~~~~

A codeword has 72 positions. Positions 0 to 63 hold data bits 0 to 63 of the codeword's 64-bit slice of the word, and positions 64 to 71 hold the check bits c0 to c7. Check bit ci is the even parity of the data bits that row i of the check matrix selects:

   ci = XOR over d = 0 to 63 of (data[d] AND row_i[d])

.. list-table:: Check matrix
   :header-rows: 1
   :widths: 12 30 58

   * - Row
     - Mask, data bits 63 to 0
     - Check bit
   * - 0
     - 0xF1000000001FFFFF
     - c0, position 64
   * - 1
     - 0xE300000FFFE0003F
     - c1, position 65
   * - 2
     - 0xC7003FF003E007C1
     - c2, position 66
   * - 3
     - 0x8F0FC0F03C207842
     - c3, position 67
   * - 4
     - 0x1F71C711C4438884
     - c4, position 68
   * - 5
     - 0x3EB65926488C9108
     - c5, position 69
   * - 6
     - 0x7CDAAA4A91152210
     - c6, position 70
   * - 7
     - 0xF8ED348D221A4420
     - c7, position 71

Every row has 26 ones. The column of a position is the 8-bit value whose bit i is that position's bit of row i. The column of check bit ci is 1 << i. The columns of the data bits are listed below in hexadecimal. Data bits 0 to 55 take the 56 columns with three ones, ordered as the triples i < j < k of their set bits are ordered lexicographically, and data bits 56 to 63 take eight columns with five ones. All 72 columns are distinct and of odd weight.

.. code-block:: text

   data bits   columns
    0 to  7    07 0B 13 23 43 83 0D 15
    8 to 15    25 45 85 19 29 49 89 31
   16 to 23    51 91 61 A1 C1 0E 16 26
   24 to 31    46 86 1A 2A 4A 8A 32 52
   32 to 39    92 62 A2 C2 1C 2C 4C 8C
   40 to 47    34 54 94 64 A4 C4 38 58
   48 to 55    98 68 A8 C8 70 B0 D0 E0
   56 to 63    1F 3E 7C F8 F1 E3 C7 8F

The all-zero codeword, zero data with zero check bits, is valid.

A read is decoded per codeword. The syndrome s is the 8-bit XOR of the check bits recomputed from the data read and the check bits read.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Syndrome
     - Outcome
   * - 0
     - No error. The data is used as read.
   * - Equal to the column of exactly one position
     - Corrected error. That position is inverted. An error in a check bit leaves the data as read.
   * - Any other nonzero value (every value of even weight, and the odd-weight values that are no column)
     - Uncorrectable error. The data is passed on as read.

Every double-bit error in a codeword therefore gives an uncorrectable error and never changes the data silently.

Stored words
~~~~~~~~~~~~

An activation word of 128 bits holds codewords 0 and 1, and a weight word of 256 bits holds codewords 0 to 3. Codeword k covers bits 64k to 64k + 63 of the word, that is bytes 8k to 8k + 7, with byte n in bits 8n + 7 to 8n. Byte n of an activation word is channel n of its pixel's channel group, so codeword 0 holds channels 0 to 7 of the group and codeword 1 channels 8 to 15. Byte n of a weight word is byte n of the 32-byte memory window that the word holds.

A stored bit is named by its codeword k and its position p from 0 to 71. Position p below 64 is bit 64k + p of the word, and position 64 + i is check bit ci of codeword k. The injection register and the location registers use this numbering.

Scratchpad organization
~~~~~~~~~~~~~~~~~~~~~~~

The location registers name a stored word by its scratchpad, bank and word address.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Scratchpad
     - Banks
     - Words per bank
     - Codewords per word
   * - Activation (``MEM`` 0)
     - 8, numbered 0 to 7
     - 1,024
     - 2
   * - Weight (``MEM`` 1)
     - 2, numbered 0 (W0) and 1 (W1)
     - 512
     - 4

The activation scratchpad holds two buffers. Banks 0 to 3 form buffer A0 and banks 4 to 7 buffer A1. A load places the pixel at (x, y) of a window, counted from the window's first column and row, and its channel group g, counted from the first group of the load, in bank {buffer, y[0], x[0] xor g[0]} at word

   (base + g x plane + (y >> 1) x half_width + (x >> 1)) mod 1024

where half_width = ceil(window width / 2) and plane = ceil(window height / 2) x half_width. The window is a tile's input window, an attention level's window or an ROI's window. The base is 0, except for the windows of an attention layer, which are packed one after another: the window of level l starts at the sum of the planes of the levels before it and is loaded as group 0. The four corners of a sample lie in four different banks.

A weight chunk is loaded from word 0 of its bank, and word w holds bytes 32w to 32w + 31 of the chunk as they lie in memory. With plain INT8 or INT4 weights, word 16b + r holds row r of block b of the chunk. A word holds two rows of a block with 4-bit codebook indices and four rows with 2-bit indices. A depthwise chunk starts with the 32-byte window that holds its first element.

Scratchpad initialization
~~~~~~~~~~~~~~~~~~~~~~~~~

Because a word that was never written can hold any pattern, both scratchpads write the all-zero codeword into every word when the block leaves reset, every bank at once and one word per bank and cycle. This takes 1,024 cycles, of which the weight banks need the first 512. ``STATUS.ECC_INIT`` reads 1 from the first cycle after the block leaves reset until the last word has been written. Counting the first cycle after the block leaves reset as cycle 0, it first reads 0 in a cycle from 1,024 to 1,028, and it stays 0 until the next reset.

While ``STATUS.ECC_INIT`` is set:

- every APB access completes as usual;
- a ``RING_TAIL`` write is a doorbell and is accepted, and ``STATUS.BUSY`` follows its usual rule, so it can be set;
- no descriptor is fetched, and the block presents no request on ``axi_ar*`` or ``axi_aw*``;
- an abort completes as an abort of an idle block and does not stop the initialization;
- an armed injection waits, because initialization writes never take one.

A ring started by a doorbell during initialization fetches its first descriptor after ``STATUS.ECC_INIT`` has cleared. Every word of both scratchpads then reads as zero with no error until a load writes it. Aborts, error drains, ``ERR_CLR`` and ``ECC_CLR`` do not initialize the scratchpads again. A reset during initialization starts it again from word 0 when the block leaves reset.

Checked reads
~~~~~~~~~~~~~

Only reads that the block issues are checked: the scratchpad reads of a sample's corners, one, two or four words of the activation scratchpad in one cycle, and the weight feeder's reads of the weight scratchpad. A word that no read reaches reports nothing. An error in a stored word is found only when the word is read, and it is found again at every later read, because the word is not written back. The next load of the word replaces it with a correct codeword.

A corrected error is reported as follows:

- ``ECC_STATUS.ACT_CE`` or ``ECC_STATUS.WGT_CE`` is set;
- when ``ECC_CE_LOC.VALID`` is clear, ``ECC_CE_LOC`` takes the codeword's location with ``VALID`` set;
- the scratchpad's half of ``ECC_CE_COUNT`` adds the number of codewords corrected in the cycle, saturating at 0xFFFF;
- ``INT_STATUS.ECC_CE`` is set;
- ``ecc_ce_o`` is high for one cycle.

The layer continues unchanged, and its results do not differ from those of a layer without the error.

An uncorrectable error is reported as follows:

- ``ECC_STATUS.ACT_UE`` or ``ECC_STATUS.WGT_UE`` is set;
- when ``ECC_UE_LOC.VALID`` is clear, ``ECC_UE_LOC`` takes the codeword's location with ``VALID`` set;
- ``ecc_ue_o`` is high for one cycle;
- unless the read was issued during a drain, the error is handled as an AXI read error with code 0x23 for the activation scratchpad or 0x24 for the weight scratchpad (see `Errors`_).

An APB read whose setup phase is in the cycle in which the fault output of a report is high, or later, sees the report in the ECC registers. ``irq_o`` follows ``INT_STATUS`` as for every other bit. An uncorrectable error sets no ``INT_STATUS`` bit of its own. Software learns of it through ``INT_STATUS.ERROR`` or, for a read during a drain, through ``ECC_STATUS``.

Codewords of one cycle
~~~~~~~~~~~~~~~~~~~~~~

When several codewords report in one cycle (several lanes, several codewords of one word, corrected and uncorrectable errors together, or both scratchpads), each is reported by its kind. The fault outputs are high for one cycle at most, whatever the number of codewords. ``ECC_CE_COUNT`` adds every corrected codeword. A location register that is free takes, among the codewords of its kind in that cycle, the one in the lowest bank, then in the lowest codeword, and one of the activation scratchpad before one of the weight scratchpad.

Reads during a drain
~~~~~~~~~~~~~~~~~~~~

During an abort or error drain the sampler keeps reading the scratchpad for the samples left in its queue, and their data is discarded. A drain runs as defined in `Performance`_, from the cycle after the ``ABORT`` write's access phase or from the cycle in which an error starts it, until the cycle in which ``STATUS.ABORTING`` clears or ``STATUS.HALTED`` is set. A read issued during a drain is checked and reported in ``ECC_STATUS``, ``ECC_CE_COUNT``, the location registers, ``INT_STATUS.ECC_CE``, ``ecc_ce_o`` and ``ecc_ue_o``. An uncorrectable error of such a read never records an error code, starts a drain, sets ``INT_STATUS.ERROR`` or halts the block, also when it is found after the drain has ended. A read issued before a drain started is handled as any other, so its uncorrectable error joins the drain and is recorded at its end (see `Concurrent requests`_).

Timing-dependent values
~~~~~~~~~~~~~~~~~~~~~~~

``ECC_CE_COUNT`` counts corrected codeword reads, not words in error, so it follows the read schedule. A word is read once for every sample corner, pass or feeder slot that needs it (a depthwise weight word is read once for each of the 16 rows of a pass, a replay pass reads no scratchpad, and a drain can read more). Like the performance counters the count is therefore timing-dependent. A model checks it against bounds: it stays 0 while no stored bit is in error, and it grows by at least 1, until it saturates, when a word with a single-bit error is read. The sticky bits of ``ECC_STATUS`` are exact. With one codeword in error, the location registers are exact. With several, each location register holds one of them, and which one depends on the order of the reads.

ECC registers
~~~~~~~~~~~~~

``ECC_STATUS`` holds four sticky bits, set by reports and cleared only by reset or ``CTRL.ECC_CLR``.

.. list-table:: ``ECC_STATUS``
   :header-rows: 1
   :widths: 12 18 70

   * - Bit
     - Field
     - Set by
   * - 0
     - ``ACT_CE``
     - A corrected error in the activation scratchpad
   * - 1
     - ``WGT_CE``
     - A corrected error in the weight scratchpad
   * - 2
     - ``ACT_UE``
     - An uncorrectable error in the activation scratchpad
   * - 3
     - ``WGT_UE``
     - An uncorrectable error in the weight scratchpad

``ECC_CE_LOC``, ``ECC_UE_LOC`` and ``ECC_INJECT_LOC`` have one format. ``ECC_CE_LOC`` and ``ECC_UE_LOC`` hold the first location of their kind since reset or ``ECC_CLR`` and keep it until ``ECC_CLR`` clears them to 0. ``ECC_INJECT_LOC`` shows the location that took the last injection and is cleared only by reset.

.. list-table:: Location registers
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``WORD``
     - Word address in the bank (0 to 1023, or 0 to 511 in a weight bank)
   * - 13:12
     - ``CODEWORD``
     - Codeword in the word (0 or 1 in the activation scratchpad, 0 to 3 in the weight scratchpad). For ``ECC_INJECT_LOC``, the injected codeword as written
   * - 18:16
     - ``BANK``
     - Bank (0 to 7, or 0 and 1 in the weight scratchpad)
   * - 20
     - ``MEM``
     - 0 activation scratchpad, 1 weight scratchpad
   * - 31
     - ``VALID``
     - A location is held

``ECC_CE_COUNT`` bits 15:0 count the corrected codewords of activation reads and bits 31:16 those of weight reads, each saturating at 0xFFFF.

Writing 1 to ``CTRL.ECC_CLR`` clears ``ECC_STATUS``, ``ECC_CE_LOC``, ``ECC_UE_LOC`` and ``ECC_CE_COUNT``. It does not change ``ECC_INJECT``, ``ECC_INJECT_LOC``, ``INT_STATUS`` or the error state. A report in the cycle of the clear wins (see `Concurrent requests`_).

Error injection
~~~~~~~~~~~~~~~

For a start-up test of the decoders, software can make the next load into a scratchpad store one word with one or two bits inverted.

.. list-table:: ``ECC_INJECT``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ARM``
     - Written as 1, arms an injection. Reads 1 while the injection is pending
   * - 1
     - ``MEM``
     - 0 activation scratchpad, 1 weight scratchpad
   * - 3:2
     - ``CODEWORD``
     - Codeword of the word
   * - 4
     - ``DOUBLE``
     - Invert ``BIT_B`` as well
   * - 14:8
     - ``BIT_A``
     - Position 0 to 71 in the codeword
   * - 22:16
     - ``BIT_B``
     - Second position 0 to 71, used when ``DOUBLE`` is set

The rules are:

- A write replaces every field in the bytes that it writes. A write with ``ARM`` 1 arms an injection with the fields that the register then holds, and a write with ``ARM`` 0 cancels a pending one. The fields other than ``ARM`` keep their values when the injection is taken.
- The first DMA write into scratchpad ``MEM`` in a cycle after the arming write's access phase takes the injection. The check bits are computed from the true data, and then position ``BIT_A`` of codeword ``CODEWORD``, and with ``DOUBLE`` also position ``BIT_B``, are inverted in the stored word. In the same cycle ``ARM`` clears and ``ECC_INJECT_LOC`` takes the written word's location with ``VALID`` set.
- A position above 71, or codeword 2 or 3 of the activation scratchpad, selects no bit. Such an injection is still taken and stores the word unchanged. ``DOUBLE`` with ``BIT_B`` equal to ``BIT_A`` inverts that one bit.
- Only DMA writes take an injection, that is the writes of activation window loads and of weight chunk loads. Initialization writes never do, so an injection armed during initialization is taken by the first load after it.
- A DMA write in the cycle of the arming write's access phase does not take the new injection. When an injection was already pending, that DMA write takes the old one, and the written value then arms again.
- Aborts, error drains, ``ERR_CLR`` and ``ECC_CLR`` keep a pending injection, and the next DMA write into that scratchpad takes it. Data that a drain discards is never written to a scratchpad. Reset cancels a pending injection.

The DMA writes the words of a load in the order in which its read data returns, so software reads ``ECC_INJECT_LOC`` to find the word that took the injection. A layer that reads that word then reports the error: a single-bit injection is corrected and counted, and a double-bit injection stops the ring with code 0x23 or 0x24.

Unprotected memories
~~~~~~~~~~~~~~~~~~~~

Every other memory of the block holds data without a check. The table lists each array, RAM or flop, with its size, what an upset in it does, and how long its data lives. RAM macros are named with their wrapper instances. The data and check arrays of ``kb_act_spad`` and ``kb_wgt_spad`` are the only RAM-wrapper instances that carry the code, and every other one is in the table. The queues of the DMA, the command processor and the post-processor are flops. The two-entry pipeline queues of the tile sequencer, and pipeline and control registers in general, are not listed.

.. list-table::
   :header-rows: 1
   :widths: 16 18 12 27 27

   * - Memory
     - Instance and build
     - Bits
     - Effect of an upset
     - Life of the data
   * - Accumulator
     - ``kb_accum`` ``u_bank``, 4 RAMs of 64 x 1,024 bits (16 macros)
     - 262,144
     - One partial sum of one pixel and output channel is wrong, so the output byte of that pixel and channel is wrong, or one offset or mask of an offset convolution
     - One tile and output-channel group, from its first pass to the post-processor's read, at most taps x input blocks x pass length cycles
   * - Offset buffer
     - ``kb_agen_deform`` ``u_even_ram`` and ``u_odd_ram``, 8 RAMs of 256 x 32 bits (8 macros)
     - 65,536
     - One offset or mask of a deformable tap, or one point or reference point of an attention tile, is wrong, so the sample is taken at another position or weight. Reads stay within the input tensor, because corners outside the image are never fetched
     - One tile, from its load or offset-mode POST to its last deformable or attention read
   * - Sample queue
     - ``kb_gather`` ``u_sample_queue``, a 512 x 119-bit RAM (16 macros) and a two-entry output buffer of 238 flop bits
     - 61,166
     - A bank address makes a hit read another, correctly coded word, which the ECC cannot see. A fraction, mask, corner flag or pad value changes the blend. A tag can move a step to another accumulator pixel or buffer, or release a buffer early or never, which can corrupt later tiles or stop the ring
     - From the address generator to the array, up to 512 steps, about one memory latency when the window misses
   * - Gather line RAM
     - ``kb_gather_miss`` ``u_line_ram``, 4 RAMs of 32 x 128 bits (8 macros)
     - 16,384
     - One byte of a pixel of a window miss is wrong in every sample that shares the line
     - From the line's arrival to the pop of the last miss that uses it
   * - Replay RAM
     - ``kb_interp`` ``u_replay_ram``, a 256 x 128-bit RAM (8 macros)
     - 32,768
     - One blended sample of the second group of a deformable pair is wrong
     - One pass, from the live pass to its replay pass
   * - Parameter buffers P0 and P1
     - ``kb_vpu``, flops
     - 4,096
     - The bias, multiplier or shift of one output channel is wrong for every pixel of the tile
     - From the parameter load to the end of the POST that frees it
   * - Store queue
     - ``kb_vpu`` ``u_store_fifo``, 10 x 129 flop bits
     - 1,290
     - One output byte or strobe is wrong
     - A few cycles
   * - Instruction queues
     - ``kb_cmd_sched``, three LOAD queues of 2 x 318, COMPUTE 2 x 347, POST 2 x 63, STORE 2 x 245 and completion queues of 58 flop bits
     - 3,276
     - An address, stride, shape or role of one instruction is wrong. A load or a store can go to another address, also outside the descriptor's tensors, a COMPUTE can walk another shape, or a token can be set or freed wrongly, which can corrupt data or stop the ring
     - From the walker to dispatch and completion, up to the compute time of a weight chunk
   * - Descriptor and decoded layers
     - ``kb_cmd_fetch`` 1,024, ``kb_cmd_decode`` 2,421 and ``kb_cmd_walker`` 2,421 flop bits
     - 5,866
     - A field of the layer is wrong for the rest of the layer, with the same effects as in an instruction
     - One layer
   * - ROI record slots
     - ``kb_cmd_roi_fetch``, flops
     - 530
     - The position or window of one ROI is wrong
     - One ROI
   * - DMA read contexts
     - ``kb_dma_rd_ctx``, 4,896 flop bits
     - 4,896
     - A beat's data or its destination is wrong before the scratchpad encodes it, so a wrong word is stored with a correct code
     - One burst, about one memory latency
   * - DMA request and write queues
     - ``kb_dma_rd_arb``, ``kb_dma_walk`` and ``kb_dma_wr`` queues, flops
     - 2,142
     - A read or write address, length, write byte or strobe is wrong. A write can change memory outside the output tensor
     - One burst
   * - Weight registers of the array
     - ``kb_mac_array``, active and shadow blocks, 2 x 16 x 256 flop bits
     - 8,192
     - One weight is wrong for the rest of a pass
     - One block, one pass
   * - Codebook slots
     - ``kb_tile_seq_feed``, 2 x 128 flop bits
     - 256
     - One codebook entry is wrong for every weight of a COMPUTE that selects it
     - One COMPUTE
   * - Level table
     - ``kb_tile_seq_attn``, flops
     - 708
     - The geometry of one attention level is wrong for a layer
     - One attention layer
   * - Line table and miss slots
     - ``kb_gather_miss``, 3,232 flop bits and two request queues of 32 x 5
     - 3,552
     - A line key or user count is wrong, so a miss takes another line's data, or a line is freed early or never, which can stop the ring
     - From allocation to the pop of the last miss that uses the line

Safety mechanisms and their limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scratchpad code corrects one inverted bit in each codeword and detects every two inverted bits in one codeword. Three or more inverted bits in one codeword can be miscorrected or pass unseen. A word is checked only when it is read. Errors are neither scrubbed nor written back, so an error stays in the word until the next load writes it, and a second upset in the same codeword before then turns a corrected error into an uncorrectable one. The code covers the stored word from the encoder at the scratchpad's write port to the decoder after its read port. Data before the encoder, in the DMA, and after the decoder, in the sampler and the weight feeder, is not covered. A fault of a macro's address decoder that reads or writes another word returns a correctly coded word, so it is not seen, and only the faults that change the bits of the word read are found. The memories of `Unprotected memories`_ have no check. The fault outputs ``ecc_ce_o`` and ``ecc_ue_o`` allow the SoC to count and react to errors without reading registers. The block claims no certification under any functional-safety standard.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Doorbell while descriptors of its client run
     - Accepted. The new tail takes effect at once, and descriptors up to it follow in ring order.
   * - Two doorbells of one client before the first is seen
     - The later tail value counts.
   * - Ring base or size write while its client is busy
     - Refused with ``apb_pslverr_o``, nothing changes.
   * - ``ENABLE`` cleared while busy
     - Started descriptors complete, no new one starts. Setting it again resumes at the next descriptor.
   * - ``INT_STATUS`` clear in the same cycle as an event of the same bit
     - The bit stays set.
   * - ``PERF_CTRL`` clear while counting
     - Every counter reads 0 in the next cycle and counts on from there.
   * - Abort during an error drain, or error during an abort drain
     - One drain. At its end the abort completes and the error, if any, is recorded.
   * - An abort completing in the same cycle as a ``RING_TAIL`` write of the same client
     - The abort wins, and ``RING_TAIL`` is set equal to ``RING_HEAD``.
   * - A new error in the same cycle as an ``ERR_CLR`` write
     - The error is recorded.
   * - A refused ``RING_TAIL`` write of a client whose access phase is the last cycle of that client's error drain
     - The write is refused and records nothing. The error of the drain is recorded.
   * - ``ABORT`` and ``ERR_CLR`` written together while halted
     - Both act. The error state clears and the abort runs.
   * - An abort request in the cycle a drain finishes
     - A second drain runs, and the abort completes at its end.
   * - Doorbells of both clients before either is granted the block (for example both during scratchpad initialization)
     - The client of higher priority is granted first, client 0 when both have the same priority. A doorbell that arrives after the grant is a doorbell of a client that waits while the other owns the block.
   * - A doorbell that gives a client of higher priority work while the owner's walker is in the last unit of a layer
     - The layer has no boundary left, so it is not cut. It completes, advances ``RING_HEAD`` and raises ``DONE`` as usual, no context is held, and then the switch completes.
   * - A doorbell that gives a client of higher priority work in the cycle in which a prefetched descriptor of the owner starts
     - Order free. Either the layer starts, and is cut at its first boundary after one unit or completes when it has one unit only, or it does not start and is fetched again when its client next owns the block. The memory and the registers of both clients end the same either way.
   * - A doorbell of either client during a wait for idle that began for a switch between clients of equal priority
     - Accepted. The switch goes on unchanged, and the running layer is not cut, because neither client has higher priority.
   * - The waiting client given higher priority during a wait for idle that began for a switch between clients of equal priority
     - With ``PREEMPT`` set the cut request rises, and the layer that the walker is in is cut at its next boundary once it has emitted a unit since its start or resume. A layer that has no boundary left completes.
   * - A change of priorities while a client holds a context
     - The context is kept, and the client resumes when it is next granted the block under the new priorities. When the change gives it higher priority than the owner and ``PREEMPT`` is set, the owner's layer is cut, and both clients then hold a context.
   * - A change of priorities, or ``PREEMPT`` cleared, during a wait for idle
     - The switch completes, and the block passes to the waiting client if it has work. Until the walker reaches a boundary the cut request follows ``CLIENT_CTRL``, so a layer whose cut condition has ceased runs to its end. A cut that has happened stays, and its context is held.
   * - An abort of the owner in the cycle in which its layer is cut
     - The abort wins. The drain runs, no context is held and ``STATUS.PREEMPTED`` is not set, ``RING_TAIL`` is set to ``RING_HEAD`` and ``INT_STATUS.ABORTED`` is set.
   * - An abort of the owner in the cycle in which its cut layer resumes
     - The abort wins. The drain runs, the context is cleared, ``RING_TAIL`` is set to ``RING_HEAD`` and ``INT_STATUS.ABORTED`` is set. The layer does not complete and raises no ``DONE``.
   * - An abort of a client in the cycle in which the block passes to it or from it
     - Order free as to whether a drain runs. In both cases the client's context is cleared, its ``RING_TAIL`` is set to its ``RING_HEAD``, its ``INT_STATUS.ABORTED`` is set, and the other client's ring is not disturbed.
   * - An abort of a client while the other client's drain runs
     - The abort is one of a client that does not own the block and completes in the cycle after the write. The drain goes on for the other client.
   * - An error of the owner in the cycle in which the other client's doorbell arrives
     - Both act. The owner's drain runs and its error is recorded in its own registers. The doorbell sets the other client's ``RING_TAIL``, and after the drain the other client is granted the block if it has work.
   * - An error of the owner in the same cycle as a refused ``RING_TAIL`` write of the other client
     - Both are recorded, each in the registers of its own client.
   * - Ring base or size write of a client that is not busy while the other client runs with prefetched descriptors and level-table, codebook and ROI record reads outstanding
     - Accepted. The written client's ``RING_HEAD``, ``RING_TAIL`` and fetch index become 0. The owner's layers, prefetched descriptors and outstanding reads are not disturbed, and its ring completes as it would without the write.
   * - ``ENABLE`` cleared while its client holds a context
     - The context keeps the client's work. The cut layer resumes when the client is granted the block, completes once and raises ``DONE`` if ``irq_en`` is set. No later descriptor of the client starts until ``ENABLE`` is set again.
   * - ``ENABLE`` of the owner cleared during a wait for idle
     - The switch goes on unchanged, and the running layer completes or is cut as before.
   * - ``ERR_CLR`` of a halted client while the other client owns the block
     - The error state clears, and the client waits for the block by the usual rules. With higher priority and ``PREEMPT`` set it has the owner's layer cut.
   * - Reads of one descriptor and writes of the previous one, without fence
     - Order free. Software must keep their memory apart or set the fence flag.
   * - Reads and writes of descriptors of different clients
     - Order free, also with ``fence`` set, because a fence orders only the descriptors of its own ring. Software must keep the two clients' memory apart.
   * - The read of a level table and writes of earlier descriptors, with or without fence
     - Order free, because the table is read with its descriptor. No descriptor may write a level table.
   * - The read of a codebook and writes of earlier descriptors, with or without fence
     - Order free, because the codebook is read with its descriptor. No descriptor may write a codebook.
   * - The reads of an ROI table and writes of earlier descriptors, without fence
     - Order free, as for every read of the layer. An earlier descriptor may write the ROI table only when the ROI-alignment descriptor has ``fence`` set.
   * - Reads and writes of the same descriptor to overlapping memory
     - Undefined. Inputs and outputs of a descriptor must not overlap.
   * - An uncorrectable scratchpad error and an AXI error that meet in one drain
     - One drain. ``ERR_CODE`` takes the code of the error that starts the drain. An AXI error starts it in the second cycle after the failing response and an uncorrectable error in the cycle in which ``ecc_ue_o`` is high. Of errors that would start it in the same cycle, the code is chosen in this order: AXI error (0x20 or 0x21), 0x23, 0x24, then the descriptor and record errors. ``ECC_STATUS`` and ``ECC_UE_LOC`` record the scratchpad error in every case.
   * - Uncorrectable errors in both scratchpads in the same cycle
     - One drain with code 0x23. ``ECC_STATUS`` shows both, and ``ECC_UE_LOC`` takes the activation location when it is free.
   * - Several lanes or codewords report in the same cycle
     - Each is reported by its kind, and each fault output is high for one cycle. ``ECC_CE_COUNT`` adds every corrected codeword. A free location register takes the codeword of its kind in the lowest bank, then the lowest codeword, activation before weight.
   * - A corrected and an uncorrectable error in the same cycle
     - Both are reported, each in its own bits and location register and on its own fault output. The uncorrectable error starts the drain unless the read was issued during one.
   * - An uncorrectable error found by a read issued during an abort or error drain, also when it is found after the drain ended
     - Reported in ``ECC_STATUS``, ``ECC_UE_LOC`` and on ``ecc_ue_o``. No code, no ``INT_STATUS.ERROR``, no new drain and no halt. An abort still completes with ``INT_STATUS.ABORTED``.
   * - An uncorrectable error found by a read issued before an abort drain started
     - One drain. At its end the abort completes and the error is recorded, as for any error during an abort drain.
   * - ``ERR_CLR`` written in the cycle in which an uncorrectable error is recorded
     - The error is recorded, as for every error.
   * - ``ECC_CLR`` written in the cycle of a report
     - The report wins: its sticky bit is set, a location of its kind is recorded with ``VALID``, and ``ECC_CE_COUNT`` holds the corrected codewords of that cycle. Bits and counts of other kinds are cleared.
   * - ``INT_STATUS.ECC_CE`` cleared in the cycle of a corrected error
     - The bit stays set.
   * - ``ECC_INJECT`` written in the cycle of a DMA write into the selected scratchpad
     - The write does not take the new value. It takes an injection that was already pending, and the written value is then pending. Otherwise the first DMA write into that scratchpad in a later cycle takes it.
   * - ``ECC_INJECT`` written while initialization runs
     - The injection waits and is taken by the first DMA write after initialization.
   * - Abort, error drain or ``ERR_CLR`` with an injection pending
     - The injection stays pending and is taken by the next DMA write into its scratchpad. Reset cancels it.

Performance
-----------

The layers of this section run on one client while the other is idle, and ``irq_o`` means that client's bit. ``PERF_CYCLES`` and ``PERF_MAC`` together give the array utilization of a run. The utilization of a layer is the number of multiply-accumulates that the layer needs on real channels (output pixels x ``out_c`` x ``in_c`` x taps for a convolution, plus those of the fused offset convolution for a deformable layer with 27 x G output channels, and output pixels x ``out_c`` x taps for a depthwise layer) divided by 512 x the cycles from the first descriptor fetch request on ``axi_ar*`` to the rising edge of ``irq_o``. The testbench measures it with a fixed memory latency.

The scratchpad checks change no rate of this section. The activation scratchpad registers its corrected read data, which adds one cycle between the sample queue and the array, so a layer can end some cycles later than with an unregistered read, and none of the rates or targets moves. The initialization after reset ends before the first descriptor fetch request, so it lies outside the measured window of every layer. Cycles of the initialization in which ``STATUS.BUSY`` is set (a doorbell was rung during it) are counted cycles with an empty sample queue, so they advance ``PERF_CYCLES`` and ``PERF_STALL_EMPTY``.

The performance counters advance only in counted cycles, which are the cycles in which ``STATUS.BUSY`` of either client is set and no drain runs. The wait for idle and the switch clear of a switch between clients are counted cycles. An abort or error drain runs from the cycle after the ``ABORT`` write's access phase, from the second cycle after the failing AXI response, from the cycle in which ``ecc_ue_o`` is high for an uncorrectable scratchpad error that starts a drain, from the cycle after an invalid descriptor reaches the point where it would start, or from the cycle after every earlier descriptor and every earlier ROI of a failing record have completed (see `Errors`_), until the cycle in which ``STATUS.ABORTING`` clears or ``STATUS.HALTED`` is set.

The stall counters split the counted cycles in which no sample left the sample queue, the point after which every step reaches the array five cycles later. In each such cycle exactly one counter advances, chosen in this order: ``PERF_STALL_EMPTY`` when the queue is empty, which includes the time between layers and while a layer's first loads are outstanding, ``PERF_STALL_MISS`` when the head sample is a window miss whose two lines have not both arrived, ``PERF_STALL_WEIGHT`` when the head sample starts a pass and the array's next weight block is not yet loaded, and ``PERF_STALL_HAZARD`` otherwise (the accumulator rule holds the head back). ``PERF_MAC`` counts a step of the array when the cycle in which its sample left the queue was counted, so it can still advance in the first five cycles of a drain and after the last counted cycle of a layer.

Every sample that leaves the queue makes one step, except in an INT4 deformable layer, where the even channel group's sample of each pixel is staged and makes no step of its own, in an attention layer, where only the last point of each query and channel group makes a step, and in an ROI-alignment layer, where only the last sample of each bin and channel group makes a step. So, once the array has taken its last step, ``PERF_MAC`` and the four stall counters add up to ``PERF_CYCLES`` when the counters were cleared while the block was idle and no INT4 deformable, attention or ROI-alignment layer ran since, and to less otherwise.

A read is in flight from the cycle after its ``axi_ar*`` handshake to the cycle of its last data beat's handshake. The mean number of reads in flight is ``PERF_READS_SUM`` / ``PERF_CYCLES``.

Each weight block is loaded into the array in 16 cycles while the previous pass runs, in every weight mode (INT8, INT4 and both codebook widths). A pass of 16 or more pixels therefore never waits for its block when the chunk that holds the block has been loaded by the time the previous pass starts.

A weight chunk of n blocks is read as n x B / 16 beats, with B = 512 for plain weights and 256 or 128 for 4-bit or 2-bit indices (see `Codebook weights`_), and the depthwise weights of a codebook layer as the 16-byte units that hold their E-byte elements. The fused offset convolution of a deformable layer reads 512 bytes per block in every case. The block holds two weight chunks on chip, so the load of a chunk starts only when the chunk two before it has been fed to the array, and its memory latency and beats must fit within the compute of one chunk to keep the array busy. A matrix multiply of 16 rows by 512 inputs to 1,024 outputs has 32 chunks, each the 32 blocks of one output group, which compute for 512 cycles and load in 1,024 beats with INT8 weights, 512 with 4-bit and 256 with 2-bit indices. At a memory latency of 200 cycles the 2-bit layer is expected to be bound by the array at about 90% utilization, the 4-bit layer by the memory latency that two chunks on chip cannot hide at about 70%, and the INT8 layer by its weight beats at about 40%. The testbench measures these rates with a fixed memory latency.

The rate of an attention layer is its point samples per cycle: Q x H x (D / 16) x L x P, with Q = ``out_w`` x ``out_h``, divided by the cycles from the first descriptor fetch request on ``axi_ar*`` to the rising edge of ``irq_o``. The testbench measures it with a fixed memory latency, and the counters do not give it.

The block samples one point per cycle while the records of the next tile load into the other half of the offset buffer. A tile of w queries samples for w x L x P cycles and loads ceil(w x L x P / 2) + ceil(w / 4) beats of records and reference points, which take about the memory latency plus 16 cycles plus one cycle per beat. The table gives the rate expected from this for each L x P at a memory latency of 200 cycles, with the largest tile width that ``ErrAttnRecords`` allows (at most 128), about 8 cycles between tiles, every point inside its level's window, and a layer long enough that its first loads and last store do not count.

.. list-table::
   :header-rows: 1
   :widths: 16 16 18 18 16 16

   * - L x P
     - ``tile_w``
     - Sampling cycles per tile
     - Load cycles per tile
     - Cycles per tile
     - Expected rate
   * - 1
     - 128
     - 128
     - 312
     - 312
     - 0.41
   * - 2
     - 128
     - 256
     - 376
     - 376
     - 0.68
   * - 3
     - 128
     - 384
     - 440
     - 440
     - 0.87
   * - 4
     - 113
     - 452
     - 471
     - 471
     - 0.96
   * - 6
     - 78
     - 468
     - 470
     - 476
     - 0.98
   * - 8
     - 60
     - 480
     - 471
     - 488
     - 0.98
   * - 9
     - 53
     - 477
     - 469
     - 485
     - 0.98
   * - 12
     - 40
     - 480
     - 466
     - 488
     - 0.98
   * - 16
     - 31
     - 496
     - 472
     - 504
     - 0.98

An ROI-alignment layer also samples one point per cycle. Each channel group g of an ROI r forms a pair (r, g), whose tiles take

   S = ``out_h`` x (w_r x s^2 + ``out_w`` - w_r)

point steps, because a bin past w_r is one step. ``PERF_MAC`` counts one step per bin and channel group, that is ``out_h`` x ``out_w`` per pair. While a pair samples, the next window load runs into the other activation buffer. When the windows of all C / 16 channel groups of an ROI fit one activation buffer ((C / 16) x ceil(height / 2) x ceil(width / 2) at most 1024), one load brings them all and the ROIs alternate between the two buffers. Otherwise the pairs alternate, and an empty window takes no load. A pair is thus bound either by its point steps or by the AXI read beats B of its loads and misses, and the layer takes about the sum over its pairs of max(S, B) cycles, plus its first loads and last store. The testbench measures the cycles from the first descriptor fetch request on ``axi_ar*`` to the rising edge of ``irq_o`` against that sum with a fixed memory latency.
