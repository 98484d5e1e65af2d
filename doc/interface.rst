Hakea-RSP interface
===================

The block has one clock, one active-low reset, an APB4 target for the
host, an AXI4 manager for row reads and result writes, an ADC ingest port, an
AXI4-Stream output for corrected samples and one interrupt line. This note
gives everything that is visible at those ports. The arithmetic behind the
results is in the specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 400 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released through two flops
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes, must be all ones
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - read data, zero on a write or an error
   * - ``pready_o``
     - out
     - 1
     - ready, low in reset
   * - ``pslverr_o``
     - out
     - 1
     - error, valid with ``pready_o``
   * - ``m_axi_ar*``
     - out/in
     - 
     - read address: ``arvalid``, ``arready``, ``arid`` (4), ``araddr`` (32),
       ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock``,
       ``arcache`` (4), ``arprot`` (3)
   * - ``m_axi_r*``
     - in/out
     - 
     - read data: ``rvalid``, ``rready``, ``rid`` (4), ``rdata`` (128),
       ``rresp`` (2), ``rlast``
   * - ``m_axi_aw*``
     - out/in
     - 
     - write address, same fields as the read address
   * - ``m_axi_w*``
     - out/in
     - 
     - write data: ``wvalid``, ``wready``, ``wdata`` (128), ``wstrb`` (16),
       ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - write response: ``bvalid``, ``bready``, ``bid`` (4), ``bresp`` (2)
   * - ``adc_valid_i``
     - in
     - 1
     - a sample is present, no backpressure
   * - ``adc_channel_i``
     - in
     - 4
     - receive channel of the sample
   * - ``adc_i_i``, ``adc_q_i``
     - in
     - 16
     - signed I and Q
   * - ``adc_chirp_i``
     - in
     - 1
     - chirp start, taken on channel 0 samples only
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - corrected sample offered
   * - ``m_axis_tready_i``
     - in
     - 1
     - sink accepts
   * - ``m_axis_tdata_o``
     - out
     - 32
     - corrected Q in bits 31:16, I in bits 15:0
   * - ``m_axis_tuser_o``
     - out
     - 5
     - channel in bits 3:0, chirp start in bit 4
   * - ``irq_o``
     - out
     - 1
     - level interrupt, registered

AXI4 manager
~~~~~~~~~~~~

Every transaction uses ID 0, INCR bursts of 16-byte beats (``arsize`` and
``awsize`` 4), ``arlock`` and ``awlock`` 0, cache 0 and prot 0. Row reads are
``HK_ROW_BURSTS`` bursts of ``HK_BURST_BEATS`` beats (``arlen`` 3 at
production size) and at most four are outstanding. The manager keeps
``rready_o`` high while it has a read outstanding. Each record is one burst
of two beats with every strobe set. Row and ring addresses wrap modulo
2^32. The write data of a record may be offered before its address is
accepted.

Reset
~~~~~

While the internal reset is asserted (from ``rst_ni`` low until two clock
edges after it rises) every valid output, ``pready_o``, ``rready_o``,
``bready_o`` and ``irq_o`` are low, so no port accepts or starts a transfer.
ADC samples are ignored. Reset abandons transactions in flight, so the AXI
subordinate must be reset with the block. Payload outputs (``araddr``,
``awaddr``, ``wdata``, ``tdata``, ``tuser``) are undefined after reset until
the first transfer of their channel.

Registers
---------

Registers are 32 bits at word-aligned byte offsets. An access completes in
the APB access phase without wait states, except ``TAB_DATA``, which inserts
two wait states. A write must have every strobe set. An access to an
unmapped offset, a write to a read-only register or a write with partial
strobes completes with PSLVERR and has no effect. Reading a write-only
register returns zero.

A transfer is decided in its setup cycle. A read returns the registers as
they were in that cycle, the push rules and table refusals see the state of
that cycle, and a write takes effect in the next cycle, the first cycle of
the access phase. An event in cycle E shows in reads whose setup cycle is
E+1 or later. The rules below that speak of one cycle mean these cycles.
Bits outside a register's fields read as zero and ignore writes.

A transfer whose setup cycle falls in reset, or whose access phase runs
through a reset, is decided in the first cycle after reset, against the
reset state of the registers. PREADY is low in that cycle and rises in the
next one, or three cycles later for ``TAB_DATA``. So after the reset the
transfer takes one wait state (three for ``TAB_DATA``), and these add to
the access cycles before the end of reset, in every one of which PREADY is
low. For example, an ``ID`` read whose setup cycle is the last cycle of
reset has one wait state, and one whose setup cycle is a cycle earlier has
two. A transfer whose setup cycle is the first cycle after reset is an
ordinary one.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x484b0100
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``QUEUE_EN``, gates pushes only
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bits 7:0 requests queued, bits 15:8 requests in flight, bit 16 row
       address staged
   * - 0x00C
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - interrupt status, see below
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per status bit
   * - 0x014
     - ``REQ_ADDR``
     - RW
     - 0
     - row address to stage for the next push, kept through a push
   * - 0x018
     - ``REQ_PUSH``
     - WO
     - 
     - bits 15:0 cell, bits 31:16 ``lambda`` (binary16). Writing pushes.
       Reads return 0.
   * - 0x01C
     - ``REQ_TAG``
     - RO
     - 0
     - bits 15:0 tag of the next accepted push
   * - 0x020
     - ``PUSH_ERR``
     - RO
     - 0
     - causes of the last refused push: bit 0 queue full, bit 1 address
       misaligned, bit 2 no address staged, bit 3 queue disabled
   * - 0x024
     - ``RING_BASE``
     - RW
     - 0
     - bits 31:5 ring base address, bits 4:0 read as zero
   * - 0x028
     - ``RING_LOG``
     - RW
     - 0
     - bits 3:0 ring size as log2 of the record count
   * - 0x02C
     - ``RING_WR``
     - RO
     - 0
     - bits 15:0 records completed
   * - 0x030
     - ``RING_RD``
     - RW
     - 0
     - bits 15:0 records consumed by the host
   * - 0x034
     - ``TAB_ADDR``
     - RW
     - 0
     - bits 11:0 word index, bit 16 table (0 calibration, 1 steering)
   * - 0x038
     - ``TAB_DATA``
     - RW
     - 
     - table word at ``TAB_ADDR``, the index then advances by one
   * - 0x040
     - ``IQC_CTRL``
     - RW
     - 0x00000e00
     - bit 0 ``CORRECT_EN``, bit 1 ``ESTIMATE_EN``, bits 12:8 ``WLOG``. A
       write applies from the sample on the ADC ports in its setup cycle.
   * - 0x044
     - ``IQC_STATUS``
     - RO
     - 0
     - bit 0 coefficient set pending, bit 1 solver busy. Bit 1 is set from
       the fifth cycle after a window's last sample is on the ADC ports
       until its set becomes pending.
   * - 0x048
     - ``IQC_REJECT0``
     - RO
     - 0
     - last reject reason of channels 0 to 7, four bits each, channel 0 in
       bits 3:0
   * - 0x04C
     - ``IQC_REJECT1``
     - RO
     - 0
     - the same for channels 8 to 15
   * - 0x050
     - ``IQC_COEF_SEL``
     - RW
     - 0
     - bits 3:0 channel for the three registers below
   * - 0x054
     - ``IQC_CIQ``
     - RO
     - 0
     - active ``c_iq`` of the selected channel, sign-extended
   * - 0x058
     - ``IQC_CQQ``
     - RO
     - 0x00004000
     - active ``c_qq``, sign-extended
   * - 0x05C
     - ``IQC_DC``
     - RO
     - 0
     - active ``dc_i`` in bits 15:0 and ``dc_q`` in bits 31:16
   * - 0x060
     - ``IQC_DISCARDS``
     - RO
     - 0
     - samples discarded at the stream output
   * - 0x064
     - ``IQC_SEQ_ERRORS``
     - RO
     - 0
     - channel sequence errors
   * - 0x068
     - ``IQC_WINDOWS``
     - RO
     - 0
     - coefficient sets solved
   * - 0x06C
     - ``IQC_SWAPS``
     - RO
     - 0
     - coefficient sets swapped in

The four counters wrap at 2^32. Reject reasons are 0 accepted, 1 zero
variance, 2 gain out of range, 3 determinant not finite and positive, and 4
phase out of range. The fields of ``IQC_REJECT0`` and ``IQC_REJECT1``
change together, when a solved set becomes pending. A write of ``WLOG``
outside 14 to 18 completes with PSLVERR and changes nothing in
``IQC_CTRL``.

A layout build with fewer than 16 channels keeps the same fields. The
reject fields of absent channels read as zero, and while ``IQC_COEF_SEL``
selects an absent channel, ``IQC_CIQ``, ``IQC_CQQ`` and ``IQC_DC`` read as
zero.

Interrupts
~~~~~~~~~~

A status bit is set by its event and cleared by writing one to it. An event
in the setup cycle of the clearing write wins. ``irq_o`` is the OR of the
status bits under their enables, registered.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``DONE``
     - a record's write response arrives
   * - 1
     - ``PUSH_ERR``
     - a push is refused
   * - 2
     - ``WRITE_ERR``
     - a record's write response is not OKAY
   * - 3
     - ``REQ_FLAGGED``
     - the write response of a record with nonzero flags arrives
   * - 4
     - ``IQC_SEQ``
     - an ADC channel arrives out of order
   * - 5
     - ``IQC_SOLVED``
     - a coefficient set becomes pending
   * - 6
     - ``IQC_REJECT``
     - a solved set has a rejected channel
   * - 7
     - ``IQC_OVERRUN``
     - a solved set replaces a pending one
   * - 8
     - ``IQC_SWAP``
     - a pending set is swapped in
   * - 9
     - ``IQC_DISCARD``
     - a stream sample is discarded

The corrector events of a sample are timed from the cycle t in which it is
on the ADC ports. A swap (``IQC_SWAP``, ``IQC_SWAPS``) is an event in cycle
t+1, in which the chirp-marked channel 0 sample is in the input register
(specification, Coefficient swap). What the swap changes in the active
coefficients and in ``IQC_STATUS`` bit 0 shows, like the event, in reads
from cycle t+2. A sequence error (``IQC_SEQ``, ``IQC_SEQ_ERRORS``) is an
event in cycle t+2, so a chirp-marked channel 0 sample that arrives out of
order while a set is pending raises its swap one cycle before its sequence
error. A discard (``IQC_DISCARD``, ``IQC_DISCARDS``) is an event in cycle
t+4, in which the sample would have been offered. It happens when the beat
offered in cycle t+3 is not accepted in that cycle.

The solved, reject and overrun events of a set (``IQC_SOLVED`` and
``IQC_WINDOWS``, ``IQC_REJECT``, ``IQC_OVERRUN``) are in the cycle in which
it becomes pending. That is the last cycle whose reads show ``IQC_STATUS``
bit 1 set. A read whose setup cycle is the next one shows bit 1 clear, bit 0
set and the new reject reasons.

Requests
--------

The host writes the row address to ``REQ_ADDR``, which stages it, and then
writes ``REQ_PUSH``. The push is accepted when ``QUEUE_EN`` is set, an
address is staged, the address is 64-byte aligned and the queue holds fewer
than ``HK_QUEUE_DEPTH`` requests. An accepted push enters the queue with the
tag in ``REQ_TAG``, the tag advances and the staged address is consumed.
Otherwise the write completes with PSLVERR, nothing is queued, ``PUSH_ERR``
records every cause that applied, the ``PUSH_ERR`` interrupt bit is set and
the staged address is kept, so the host can retry. Reset clears
``QUEUE_EN`` and the staged address, so a push that straddles a reset is
refused. A request leaves the queue in the cycle before the first ARVALID
of its row.

Results
-------

Each request writes one 32-byte record into the ring at
``RING_BASE + 32 * (n mod 2^RING_LOG)``, where ``n`` counts the records
issued since reset. Records leave in tag order. The writer waits while
``n - RING_RD`` (modulo 2^16) is ``2^RING_LOG`` or more, so it goes on only
while ``RING_RD`` is from ``n - 2^RING_LOG + 1`` to ``n``, modulo 2^16. A
``RING_RD`` written ahead of ``n`` by 1 to ``2^16 - 2^RING_LOG`` holds the
writer. One written further ahead lets it go on, because the difference
then counts fewer than ``2^RING_LOG`` records unread. The writer offers the
address and the data of a record together, so the data can complete before
the address. ``RING_WR`` advances when a record's write response arrives,
whatever the response. A response other than OKAY sets ``WRITE_ERR``.

.. list-table:: Record layout
   :header-rows: 1

   * - Bytes
     - Field
   * - 1:0
     - tag
   * - 3:2
     - cell
   * - 4
     - flags (bit 0 ``row_nonfinite``, 1 ``read_error``, 2
       ``pivot_clamp``, 3 ``den_nan``, 4 ``scale_invalid``, 5
       ``lane_invalid``, 6 reserved and zero, 7 ``lane_nan``)
   * - 5
     - peak count, 0 to 4
   * - 7:6
     - scale exponent ``e``, signed
   * - 15:8
     - angle index of peaks 0 to 3, 16 bits each, 0xffff when unused
   * - 31:16
     - power of peaks 0 to 3, binary32, zero when unused

Peak 0 is the strongest. Bytes are little-endian, so byte 0 is bits 7:0 of
the first write beat.

Tables
------

The calibration table holds ``HK_ROW_LEN`` complex binary16 words, one per
row element, reset to 1 + 0i. The steering table holds ``HK_ANGLES *
HK_SUB_LEN`` complex binary16 words, word ``a*M + i`` being element ``i`` of
angle ``a``. Its contents are undefined after power-up and kept through
reset. The host sets ``TAB_ADDR`` and then reads or writes ``TAB_DATA``
repeatedly. An index outside the selected table gives PSLVERR without
effect or advance. ``TAB_ADDR`` stays writable while requests are in flight,
and only ``TAB_DATA`` accesses are refused then.

A ``TAB_DATA`` write takes effect at the end of its first access cycle, so
a reset that falls after that edge leaves a steering word written. A reset
that falls within that cycle can leave the steering word being written
undefined and changes no other steering word, and the calibration table is
reset anyway. Either way a write whose access phase runs through a reset is
decided again after the reset, writes calibration word 0, which the reset
``TAB_ADDR`` selects, and completes without PSLVERR.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - push and pop in the same cycle with the queue full
     - the push is refused, because it sees the count at the start of the
       cycle
   * - table access, or a write of ``RING_BASE`` or ``RING_LOG``, while a
       request is queued or in flight (popped and its write response not
       yet received)
     - PSLVERR, no effect
   * - ring full
     - the writer waits, and the next request waits for a result credit
       before its lane work
   * - ``RING_RD`` written in the cycle the writer checks for space
     - the new value counts from the next cycle. The writer checks for space
       in the cycle before it offers a record.
   * - ``REQ_ADDR`` written while an address is staged
     - the new address replaces it
   * - a set solved in the cycle of a chirp-marked swap
     - the swap takes the set pending before that cycle and the new set
       becomes pending without overrun
   * - a set solved while another is pending
     - the new set replaces it and ``IQC_OVERRUN`` is set
   * - status event and a clearing write in the same cycle
     - the bit stays set
