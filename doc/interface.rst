Interface
=========

Dunite-MMSE is one synchronous block on a single clock ``clk`` with one
synchronous active-low reset ``rst_n``. You feed it frequency-domain antenna
samples and per-granule channel estimates on two AXI4-Stream inputs, and it
returns equalized layer symbols with their SINR on one AXI4-Stream output. You
configure it through an AXI4-Lite register port, and you mark slot boundaries
with a strobe. Arithmetic is defined in the Arithmetic chapter.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Full size
     - Layout size
     - Meaning
   * - ``NANT``
     - 8, 16, 24, 32
     - 32
     - 8
     - Receive antennas
   * - ``NLAYER``
     - 2 to 8
     - 8
     - 4
     - Largest layer count of an allocation
   * - ``NRB_MAX``
     - 25 to 273
     - 273
     - 25
     - Largest carrier in resource blocks (PRBs)
   * - ``EQ_ANT_PER_CYCLE``
     - 1, 2, 4, 8, 16
     - 16
     - 1
     - Antennas the equalizer takes per cycle, dividing ``NANT``
   * - ``GRAM_MACS``
     - 1 to 32
     - 32
     - 1
     - Complex multipliers of the Gram unit, dividing ``NANT``
   * - ``FILT_MACS``
     - 1 to 64
     - 64
     - 1
     - Complex multipliers of the filter unit
   * - ``INV_II``
     - 1, 2, 4, 8, 64
     - 1
     - 64
     - Cycles per granule per inverter step
   * - ``WHT_MACS``
     - 1 to ``NANT * NLAYER``, dividing ``NANT * NLAYER``
     - 256
     - 8
     - Complex multipliers of the whitening unit
   * - ``CINV_MACS``
     - 1 to ``NANT * NANT``, dividing ``NANT * NANT``
     - 128
     - 4
     - Complex multipliers of the covariance inverter

``NANT * NLAYER`` must be a multiple of 16, so that a granule is a whole
number of beats. The last six parameters change only the timing of the block
and its cycle estimate, which ``ESTIMATE`` reads and the budget check of a
commit uses.

Elaboration stops with an error when ``NLAYER`` is outside 2 to 8,
``NANT * NLAYER`` is not a multiple of 16, ``GRAM_MACS`` or
``EQ_ANT_PER_CYCLE`` does not divide ``NANT``, ``FILT_MACS`` is below 1 or
``INV_II`` is not one of its five values, or ``WHT_MACS`` or ``CINV_MACS`` is
outside its range. A simulation stops at time 0 when an
RE takes more than two sample beats (``NANT`` above 32) or
``EQ_ANT_PER_CYCLE`` does not divide 16. Other values outside the table are
not checked, and you must not use them.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_smp_tvalid``
     - in
     - 1
     - Antenna samples
   * - ``s_axis_smp_tready``
     - out
     - 1
     -
   * - ``s_axis_smp_tdata``
     - in
     - 512
     -
   * - ``s_axis_smp_tlast``
     - in
     - 1
     - Last beat of a symbol
   * - ``s_axis_smp_tuser``
     - in
     - 16
     - Sample sideband
   * - ``s_axis_est_tvalid``
     - in
     - 1
     - Channel estimates
   * - ``s_axis_est_tready``
     - out
     - 1
     -
   * - ``s_axis_est_tdata``
     - in
     - 512
     -
   * - ``s_axis_est_tlast``
     - in
     - 1
     - Last beat of a granule
   * - ``s_axis_est_tuser``
     - in
     - 32
     - Estimate sideband
   * - ``m_axis_eq_tvalid``
     - out
     - 1
     - Equalized symbols
   * - ``m_axis_eq_tready``
     - in
     - 1
     -
   * - ``m_axis_eq_tdata``
     - out
     - 256
     -
   * - ``m_axis_eq_tlast``
     - out
     - 1
     - Last RE of an allocation in a symbol
   * - ``m_axis_eq_tuser``
     - out
     - 160
     - SINR, epoch, flags and RE identity
   * - ``s_axil_awvalid``
     - in
     - 1
     - Register write address
   * - ``s_axil_awready``
     - out
     - 1
     -
   * - ``s_axil_awaddr``
     - in
     - 12
     - Byte address
   * - ``s_axil_wvalid``
     - in
     - 1
     - Register write data
   * - ``s_axil_wready``
     - out
     - 1
     -
   * - ``s_axil_wdata``
     - in
     - 32
     -
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes
   * - ``s_axil_bvalid``
     - out
     - 1
     - Write response
   * - ``s_axil_bready``
     - in
     - 1
     -
   * - ``s_axil_bresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_axil_arvalid``
     - in
     - 1
     - Register read address
   * - ``s_axil_arready``
     - out
     - 1
     -
   * - ``s_axil_araddr``
     - in
     - 12
     - Byte address
   * - ``s_axil_rvalid``
     - out
     - 1
     - Read data
   * - ``s_axil_rready``
     - in
     - 1
     -
   * - ``s_axil_rdata``
     - out
     - 32
     -
   * - ``s_axil_rresp``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``sym_strobe``
     - in
     - 1
     - Symbol strobe, one cycle per symbol
   * - ``sym_index``
     - in
     - 4
     - Symbol number within the slot, valid with ``sym_strobe``
   * - ``slot_num``
     - in
     - 8
     - Slot number, valid with ``sym_strobe``
   * - ``active_epoch``
     - out
     - 4
     - Epoch of the current slot context
   * - ``irq``
     - out
     - 1
     - Interrupt, registered OR of the enabled interrupt status bits

The AXI4-Stream ports carry no ``tkeep`` or ``tstrb``, so every beat is whole,
and the AXI4-Lite port has no ``awprot`` or ``arprot``.

Cycles in this chapter are counted at the ports. A transfer, strobe or write
is in cycle ``c`` when it is taken at the clock edge that ends cycle ``c``, and
what it changes is seen from cycle ``c + 1``.

Slot timing
-----------

A cycle with ``sym_strobe`` high and ``sym_index`` equal to 0 is a slot
boundary, and the slot that starts there is named by ``slot_num`` in that
cycle. Strobes with any other ``sym_index`` have no effect. The block keeps two
slot contexts, the current slot and the previous slot, each with its slot
number, its epoch and its table (the active table for the current slot, the
previous table for the slot before). From the cycle after a boundary in cycle
``b``, the slot named at ``b`` is current and the slot that was current is
previous. The slot that was previous then has no context.

From one boundary to the next, the slot number must advance by 1 to 127,
modulo 256. A number can be skipped, but one that repeats or steps back (for
example 4, 5, 4) leaves the outcome of the granules and REs of the slots
involved undefined.

A sample RE is matched to a context by its slot tag, with the contexts and
tables of the cycle after its last sample beat is accepted. An RE whose last
beat is accepted in a boundary cycle therefore already sees the new contexts.
A tag that names neither context is unknown.

``active_epoch`` is the epoch of the current slot context, and 0 before the
first boundary. Sources of samples and estimates tag their data with the epoch
they believe is in force, so that data prepared for another table is
recognized.

Streams
-------

Samples
~~~~~~~

A beat carries 16 antennas. Antenna ``a`` of a resource element (RE) is in beat
``a / 16`` at lane ``a % 16``. Lane ``j`` holds I in bits ``32j+15:32j`` and Q in
bits ``32j+31:32j+16``. One RE takes ``ceil(NANT / 16)`` beats, and lanes past
``NANT`` in its last beat are ignored. A symbol carries every RE of the
configured carrier, ``NRB * 12`` REs in ascending subcarrier order, and
``tlast`` marks the last beat of the symbol. Only data symbols are sent.

.. list-table:: Sample ``tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Slot tag
   * - 11:8
     - Symbol index
   * - 15:12
     - Source epoch

``tuser`` must be constant over the beats of one RE. The block samples it on
the first beat. After a ``tlast`` the next beat is subcarrier 0 of a new
symbol.

Estimates
~~~~~~~~~

A granule is one ``NANT x NLAYER`` complex matrix, whatever the allocation's
layer count. Matrix entry ``e = antenna * NLAYER + layer`` is in beat
``e / 16`` at lane ``e % 16``, with the lane layout of the samples, so a
granule takes ``NANT * NLAYER / 16`` beats. ``tlast`` marks its last beat.
Entries of layers at or above the allocation's layer count, and of antennas
disabled in its ``ANT_MASK``, are ignored.

.. list-table:: Estimate ``tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Slot tag
   * - 11:8
     - Source epoch
   * - 15:12
     - Allocation index
   * - 24:16
     - Granule index within the allocation, ascending PRB, or the covariance group index
   * - 25
     - Entry kind for an allocation with ``IRC`` set: 0 for a channel granule, 1 for a
       covariance entry. Ignored for an allocation with ``IRC`` clear.
   * - 31:26
     - Reserved, ignored

``tuser`` is sampled on the first beat of an entry. A source written for an
allocation with ``IRC`` clear can drive bits 31:25 to any value.

A covariance entry carries the interference-plus-noise covariance ``R`` of one
covariance group (section Configuration and commit) as ``R = D M D``, in
sample LSB squared. Its first beat is a header with the exponent ``d[k]`` of
antenna ``k``, a signed 5-bit value in bits ``16k+4:16k``. The other header bits
are ignored. The upper triangle of ``M`` follows in row-major order, entry
``(i, j)`` with ``i <= j`` as entry ``e = i * NANT - i (i - 1) / 2 + (j - i)``,
in beat ``1 + e / 16`` at lane ``e % 16`` with the lane layout of the samples.
Lanes past the last entry are ignored, and ``tlast`` marks the last beat. An
entry therefore takes ``1 + ceil(NANT (NANT + 1) / 32)`` beats: 4, 10, 20 and
34 at 8, 16, 24 and 32 antennas. The Arithmetic chapter (section
Interference-rejection combining) defines how the entry is used. Entries of
masked antennas and the imaginary parts of the diagonal are ignored.

Output
~~~~~~

One beat is one RE. Layer ``l`` holds I in bits ``32l+15:32l`` and Q in bits
``32l+31:32l+16``, and layers at or above the allocation's layer count are
zero. ``tlast`` is high on the last RE of an allocation within a symbol, that
is the RE of the allocation's last PRB and subcarrier 11, and on the RE that
carried the sample ``tlast``. REs leave in the order their samples arrived.
``tdata``, ``tlast`` and ``tuser`` are not reset and have no defined value
while ``tvalid`` is low.

.. list-table:: Output ``tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 127:0
     - SINR of layer ``l`` in bits ``16l+15:16l`` (format in the Arithmetic chapter),
       0 for layers at or above the layer count
   * - 131:128
     - Epoch of the RE's slot context
   * - 139:132
     - Flags
   * - 143:140
     - Allocation index
   * - 147:144
     - Symbol index, from the sample ``tuser``
   * - 155:148
     - Slot tag, from the sample ``tuser``
   * - 159:156
     - Layer count of the allocation

.. list-table:: Flags
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``NEAR_SINGULAR``
     - The granule's determinant or gain floor was applied. The RE is equalized.
   * - 1
     - ``EST_MISSING``
     - The granule's estimate is missing or was dropped. The RE is zeroed.
   * - 2
     - ``EPOCH_MISMATCH``
     - The sample's source epoch, or the epoch of the bank found when the RE starts in
       the equalizer, differs from the epoch of the RE's slot context. The RE is zeroed.
   * - 3
     - ``LATE``
     - The RE had no weights by its deadline. The RE is zeroed.
   * - 4
     - ``UNKNOWN_SLOT``
     - The slot tag names neither context. The RE is zeroed.
   * - 5
     - ``ABORTED``
     - The RE belongs to a slot that a datapath abort ended. The RE is zeroed.
   * - 6
     - ``TRUNCATED``
     - A sample ``tlast`` truncated the RE. The RE is zeroed.
   * - 7
     - ``COV_MISSING``
     - The RE belongs to an IRC granule whose covariance entry is missing or was
       dropped. The RE is zeroed.

A zeroed RE has all data and every SINR field at zero. A flag is set only on
the REs it applies to.

Registers
---------

The register port is AXI4-Lite with 32-bit data and a 12-bit byte address. It
takes one write and one read at a time, and a write and a read can be accepted
in the same cycle. A write's address and data may arrive in either order or
together. The write is accepted in the cycle in which the second of them is
taken, and it takes effect in that cycle. Its response is offered from the next
cycle. A read is accepted in the cycle its address is taken, returns the state
of that cycle, before any write accepted in the same cycle, and its data is
offered from the next cycle. Each channel takes a new request in the same cycle
as the handshake of the previous response. While no write is in progress, a
write whose address and data come together is accepted in the first cycle in
which both are valid, and while no read is in progress, a read address is taken
in the first cycle in which it is valid.

Byte strobes are honored on read-write registers. Reserved bits read as zero
and ignore writes. An access to an address not listed below gets ``SLVERR``,
as does an address whose two low bits are not zero and a write to a read-only
register. A read that gets ``SLVERR`` returns zero. A read of a write-only
register returns zero with ``OKAY``. ``COMMIT``, ``CTR_CLEAR`` and ``ABORT``
act only when byte lane 0 is strobed and bit 0 is 1, and other writes to them
have no effect. A write to ``IRQ_STATUS`` clears only bits in strobed byte
lanes.

The register header ``sw/dn_mmse_regs.h`` names each register with the prefix
``DN_MMSE_`` (``DN_MMSE_COMMIT_STATUS``), and each field, bit and code of this
chapter with the prefix and the name of its group (for example
``DN_MMSE_COMMIT_STATUS_CODE_MASK``, ``DN_MMSE_DESC_LAYERS_MASK``,
``DN_MMSE_GRAN_2PRB``, ``DN_MMSE_COMMIT_PENDING``, ``DN_MMSE_IRQ_LATE``,
``DN_MMSE_CTR_RE_LATE``, ``DN_MMSE_FLAG_LATE`` and ``DN_MMSE_VAL_OVERLAP``).

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x444E4D31
     - Block identifier
   * - 0x004
     - ``PARAM``
     - RO
     - build
     - [5:0] ``NANT``, [11:8] ``NLAYER``, [24:16] ``NRB_MAX``
   * - 0x008
     - ``VERSION``
     - RO
     - 0x00000100
     - [15:8] ``MAJOR``, [7:0] ``MINOR`` release number (1.0)
   * - 0x010
     - ``COMMIT``
     - WO
     - 0
     - [0] ``REQUEST``, write 1 to request a commit
   * - 0x014
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [1:0] ``STATE`` (0 ``IDLE``, 1 ``VALIDATING``, 2 ``PENDING``), [7:4] ``CODE``,
       the last result code, [11:8] ``INDEX``, the allocation index of the last
       rejection, [16] ``VALID``, a result exists
   * - 0x018
     - ``SLOT_STATUS``
     - RO
     - 0
     - [3:0] ``EPOCH``, the epoch of the current slot context, [15:8] ``SLOT``, the
       current slot number, [16] ``SEEN``, a boundary has been seen
   * - 0x01C
     - ``ESTIMATE``
     - RO
     - 0
     - [19:0] cycle estimate of the weight path computed by the last validation that
       reached the budget check, saturated at 2^20 - 1
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [8:0] interrupt status, one bit per source of the Interrupts table
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [8:0] interrupt enable, one bit per source
   * - 0x028
     - ``CTR_CLEAR``
     - WO
     - 0
     - [0] ``ALL``, write 1 to clear every counter
   * - 0x02C
     - ``ABORT``
     - RW
     - 0
     - [0] ``REQUEST`` on a write, 1 to request a datapath abort, and ``BUSY`` on a
       read, 1 while an abort is in progress
   * - 0x030
     - ``INTAKE_LEAD``
     - RW
     - 2048
     - [15:0] cycles before a late release at which the estimate intake is closed
   * - 0x040
     - ``SH_NRB``
     - RW, shadow
     - ``NRB_MAX``
     - [8:0] carrier size ``NRB`` in PRBs
   * - 0x044
     - ``SH_BUDGET``
     - RW, shadow
     - 11880
     - [15:0] symbol budget ``BUDGET`` in cycles
   * - 0x048
     - ``SH_DET_FLOOR``
     - RW, shadow
     - 16
     - [23:0] determinant floor ``DET_FLOOR``
   * - 0x04C
     - ``SH_OUT_SHIFT``
     - RW, shadow
     - 12
     - [4:0] output scale ``OUT_SHIFT``
   * - 0x050 to 0x05C
     - ``ACT_NRB`` to ``ACT_OUT_SHIFT``
     - RO
     - as above
     - Active copy of the four registers above, in the same order
   * - 0x080 + 4i
     - ``CTR[i]``, i = 0 to 24
     - RO
     - 0
     - Counter ``i``
   * - 0x100 + 16a + 4w
     - ``SH_DESC[a]``, a = 0 to 15
     - RW, shadow
     - 0
     - Allocation descriptor word ``w``
   * - 0x200 + 16a + 4w
     - ``ACT_DESC[a]``
     - RO
     - 0
     - Active copy of the descriptor

.. list-table:: Descriptor words
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - 0
     - ``CTRL``
     - [0] ``EN``, [7:4] ``LAYERS`` (1 to 8), [9:8] ``GRAN`` (0 ``1PRB``, 1 ``2PRB``,
       2 ``4PRB``, for 1, 2 or 4 PRBs), [10] ``IRC`` (0 MMSE, 1 interference-rejection
       combining), [13:12] ``COV_GROUP`` (0 ``COV4``, 1 ``COV8``, 2 ``COV16``,
       3 ``COV32``, for covariance groups of 4, 8, 16 or 32 PRBs), [24:16] ``PRB_START``
   * - 1
     - ``COUNT``
     - [8:0] ``PRB_COUNT``
   * - 2
     - ``NOISE``
     - [31:0] ``NOISE_VAR``, noise variance in sample LSB squared, or the diagonal load of
       the covariance when ``IRC`` is set
   * - 3
     - ``MASK``
     - [31:0] ``ANT_MASK``, bit ``k`` enables antenna ``k``. Bits at or above ``NANT`` are
       stored and read back, but they enable no antenna.

Configuration and commit
------------------------

You write a new configuration into the shadow copy (``SH_*`` registers and
``SH_DESC``) and then write 1 to ``COMMIT``. The block then validates the
shadow copy and, if it is clean, applies it at a slot boundary. Antenna masks
are part of the table like every other field, so a new mask takes effect at
the boundary that applies the commit.

A ``COMMIT`` write accepted in cycle ``t`` starts a commit if no commit is
validating or pending in that cycle. The shadow copy is locked while a commit
is validating or pending, so the table that is applied is the table that was
validated. Writes that meet the lock are listed under Requests that meet.
Reads of the shadow copy are answered with ``OKAY`` at any time. The shadow
copy keeps its contents through a commit, whether it is applied or rejected,
so the next configuration needs only the fields that change.

Validation takes ``V = 320`` cycles. It reports the first fault it finds,
checking the global fields first and then each enabled allocation in index
order. For one allocation the order is illegal field, PRB range, layers, then
overlap with a lower-index enabled allocation. Only a table that passes all of
these reaches the budget check, which compares the cycle estimate of the
Arithmetic chapter with ``BUDGET``.

.. list-table:: Validation result codes
   :header-rows: 1

   * - Code
     - Name
     - Fault
   * - 0
     - OK
     - None
   * - 1
     - ``ILLEGAL_FIELD``
     - ``NRB`` is 0 or above ``NRB_MAX``, ``BUDGET`` is 0, or ``DET_FLOOR`` is 0 or at
       least 2^23, each reported with allocation index 0. Or an enabled allocation has
       ``LAYERS`` 0 or above ``NLAYER``, ``GRAN`` 3, or ``PRB_COUNT`` 0.
   * - 2
     - ``PRB_RANGE``
     - ``PRB_START + PRB_COUNT`` is above ``NRB``
   * - 3
     - ``LAYERS_ANT``
     - ``LAYERS`` is above the number of enabled antennas in ``ANT_MASK``
   * - 4
     - ``OVERLAP``
     - The PRB range overlaps a lower-index enabled allocation
   * - 5
     - ``OVER_BUDGET``
     - The cycle estimate of the slot's weight path is above ``BUDGET``. The Arithmetic
       chapter (section Cycle estimate) gives the allocation index that is reported.

``COMMIT_STATUS`` reads state 1 (validating) from cycle ``t + 1`` to
``t + V - 1`` and the result from cycle ``t + V``. A clean result sets code 0,
keeps the allocation index of the last rejection and makes the commit pending.
A rejected commit sets the code and allocation index, returns the state to
idle and unlocks the shadow copy. The active table stays in force, whatever
the code.

``ESTIMATE`` does not change during validation, so a read accepted in cycle
``t + V - 1`` or earlier returns the previous estimate. When validation
reaches the budget check (code 0 or 5), a read accepted in cycle ``t + V`` or
later returns the new estimate. A validation that stops at codes 1 to 4 leaves
``ESTIMATE`` unchanged.

A pending commit is applied by the first boundary in cycle ``t + V`` or later.
In that cycle the previous table takes the active table, the active table takes
the shadow table, the epoch increments, wrapping from 15 to 0, and the state
returns to idle. A boundary earlier than ``t + V`` leaves the commit to the
following boundary, whole, so a slot never runs under two tables. At a boundary
with no pending commit the previous table still takes the active table. From
the cycle after the boundary, the ``ACT_*`` registers, ``ACT_DESC``,
``SLOT_STATUS``, the state field of ``COMMIT_STATUS`` and ``active_epoch`` show
the new state.

A disabled allocation holds no granules. The granule list of a slot is its
enabled allocations in index order, each in ascending PRB order. Allocation
``a`` holds ``ceil(PRB_COUNT / granularity)`` granules, and its first granule's
list position is the sum of the granule counts of the lower-index enabled
allocations. A granule covers ``granularity`` PRBs from
``PRB_START + index * granularity``, and the last one may cover fewer.

An enabled allocation with ``IRC`` set also holds
``ceil(PRB_COUNT / cg)`` covariance groups, with ``cg`` the group size of its
``COV_GROUP`` field. Group ``g`` covers ``cg`` PRBs from
``PRB_START + g * cg``, and the last one may cover fewer, so a group holds whole
granules and granule ``n`` belongs to group ``n * granularity / cg``. The slot's
list begins with one covariance entry per group of every IRC allocation, in
allocation order and ascending group order, and continues with the granule
list above, so ``Nc``, the number of covariance groups of the slot, is added to
every granule's list position. ``COV_GROUP`` is ignored when ``IRC`` is clear,
and a slot with no IRC allocation has the list of release 1.0. ``Nc`` is at most
``floor((NRB_MAX + 48) / 4)``, 80 at full size, which the covariance store
holds.

Estimate intake
---------------

The block takes the estimates of one slot at a time, in slot order. The intake
of slot ``s`` opens in the second cycle after its boundary, or in the cycle
after the intake of the slot before closes, whichever is later, and it takes
granules from the cycle after it opens. An intake does not open in the cycle
after a boundary or after an abort request, and then opens one cycle later.

A granule's first beat is judged in the cycle after it is accepted, unless that
cycle is the cycle after a boundary, a cycle in which an intake opens or
closes, or the cycle after an abort request, or the granule would be accepted
while the granule store is full. It is then judged in the first later cycle
free of these. The intake takes the first beat in the cycle it is judged and
every later beat in the cycle after it is accepted. While a first beat waits to
be judged, ``s_axis_est_tready`` is low, so the next beat is accepted in the
judgment cycle at the earliest. The judgment is as follows:

* A granule tagged with the open intake slot is accepted if its source epoch
  equals the slot's epoch. Otherwise it is dropped and counted.
* A granule tagged with the current slot while the previous slot's intake is
  still open closes that intake in the cycle it would be judged, and it is
  judged once the current slot's intake opens.
* Any other granule is dropped and counted.

While the first beat of a granule names a slot that has not begun (tag minus
current slot, modulo 256, from 1 to 127), or comes before the first boundary
after reset, ``s_axis_est_tready`` stays low, so ``tready`` depends on
``tuser`` in that cycle. A granule with the wrong source epoch is not placed, so
it marks no granule missing and leaves its list position open, and a correct
copy can still be accepted.

Within a slot, granules must arrive in list order. A granule that skips ahead
marks the skipped granules missing at once. A granule whose list position is
not above the last accepted one, whose allocation is disabled, or whose index
is beyond its allocation is dropped and counted. A granule whose ``tlast``
comes early or late is dropped and counted, and the block resynchronizes on
the next ``tlast``. Such a granule is judged at its first beat like any other,
so the granules it skips are marked missing and a later copy of one of them is
dropped, while its own list position stays open.

The intake of slot ``s`` closes in the cycle ``x`` of the earliest of these
events:

* Its last listed granule is accepted. ``x`` is the cycle after the intake
  takes that granule's last beat.
* ``BUDGET`` cycles of slot ``s`` pass without a beat of an accepted granule.
  ``x`` is ``f + BUDGET + 1``, with ``f`` the cycle in which the intake took the last
  such beat. This timer starts with the first accepted granule.
* The lead close of slot ``s`` is reached, as described below.
* A granule of the current slot would be judged while slot ``s`` is the
  previous slot, as above.
* The boundary of slot ``s + 2`` comes, or where slot numbers are skipped, the
  first boundary whose slot number minus ``s``, modulo 256, is at least 2.
  ``x`` is the cycle after it.

A slot with no enabled allocation closes its intake in the cycle after it
opens. A granule that was accepted at its judgment and whose last beat is
accepted in cycle ``x - 1`` or later is consumed to its ``tlast`` and dropped,
and its list position is marked missing, so it is counted by counters 7 and 9.
Any other granule of a slot whose intake has closed is consumed and dropped as
well. Granules still outstanding at the close are marked missing, and
the weights of the slot are released to the data path once its accepted
granules are computed.

The lead close is set by the first RE of slot ``s`` that waits for weights,
that is the first sample RE tagged with slot ``s`` that is stored in the symbol
buffer with its source epoch equal to the slot's epoch, is not truncated and is
not aborted. Let ``c`` be the cycle in which its last sample beat is accepted
and ``D`` its deadline (see Late release). The lead close is in cycle
``x = max(D - INTAKE_LEAD, c + 2) + 1``, with ``INTAKE_LEAD`` the value in force
in cycle ``x - 1``, whichever REs of slot ``s`` have left by then. When
``INTAKE_LEAD`` is not below the symbol budget, ``x`` is therefore ``c + 3``. If
that cycle comes before or in the cycle in which the intake of slot ``s`` opens,
the intake closes in the cycle after it opens.

Covariance entries
~~~~~~~~~~~~~~~~~~

A covariance entry is an estimate entry with ``tuser[25]`` set whose
allocation has ``IRC`` set in the table of its slot, enabled or not. An entry
tagged with a slot that is neither the current nor the previous slot is taken
as a channel granule, because the block no longer holds that slot's table. It is
judged, placed and closed out by every rule above, with the list of section
Configuration and commit, so the covariance entries of a slot come before its
granules. These rules differ:

* Its list position is that of covariance group ``tuser[24:16]`` of its
  allocation. A group index beyond the allocation's groups drops the entry.
* Its ``tlast`` must come on beat ``1 + ceil(NANT (NANT + 1) / 32)``.
* It is counted with counters 21 to 23 in place of counters 6 to 10. An entry
  of an aborted slot is counted with counter 18, as a granule is.
* Beats of an accepted covariance entry restart the ``BUDGET`` timer of the
  close, as beats of an accepted granule do.

A covariance group is present when its entry is accepted, and missing when
its list position is skipped, left open at the close or held by an entry that
was dropped. An IRC granule of a missing group is still accepted, computed
with no covariance and written to its bank with ``COV_MISSING``, so each of its
REs leaves zeroed with that flag (Arithmetic chapter, section
Interference-rejection combining). A granule that arrives before its group's
covariance entry skips that entry's list position, so the group is missing and
a later copy of the entry is dropped as out of order.

The block holds the covariance entries of one slot while their groups are
inverted and whitened. While a slot's granules are still being whitened with
its covariance groups, the first beat of a covariance entry of the next slot
can wait with ``s_axis_est_tready`` low, until the groups of the earlier slot
that the entry's store room holds have been whitened. This needs nothing from
the estimate input, so the input never waits on itself.

The covariance store has ``floor((NRB_MAX + 48) / 4)`` slots. An accepted
entry takes one from its judgment, and each run of consecutive missing groups
takes one when it is passed on. A covariance entry is judged later, as a
granule is while the granule store is full, in any of these cases:

* No store slot is free for it, or for it and the missing run it leaves ahead
  of it.
* A missing run is still waiting for a store slot.
* It leaves a missing run, and the intake took the last beat of the covariance
  entry before it fewer than four cycles earlier.

Its first beat then waits in the block. A granule that leaves missing groups
is judged later while four missing runs wait for store slots.

Weight banks
------------

Weights are kept in two banks. A bank holds the weights, exponents, SINR and
flags of one slot, tagged with that slot's number and epoch. An RE is
equalized only with a bank whose slot and epoch equal the RE's own.

Every slot whose intake closes takes a bank, whether or not any of its
granules was accepted. The weight path takes the bank when one of the two
banks is free and it has released the bank of the slot before, either when the
slot's first computed granule reaches it or after the slot's intake closes. It
releases the bank ready once the slot's accepted granules are written.

The equalizer takes the ready bank of a slot for the first RE of that slot
that starts in it with the bank's slot and epoch and with no flag yet that
zeroes it. An RE that leaves with ``EPOCH_MISMATCH``, ``LATE``,
``UNKNOWN_SLOT`` or ``TRUNCATED`` has therefore taken no bank. The equalizer
gives a bank back when an RE of another known slot reaches it, whatever the
RE's flags, or once the bank has expired and no RE waits. An RE consumed as
uncovered does not reach the equalizer.

A slot with no accepted granule has a ready bank with no granule in it, and
each of its REs that waits for weights leaves with ``EST_MISSING`` once that
bank is ready, unless its deadline comes first. A slot whose intake is closed
by an abort, or whose bank is still not taken at the boundary of slot
``s + 2``, which includes a slot whose intake closes at that boundary before a
computed granule has taken a bank, holds no bank.

The bank of slot ``s`` expires at the boundary of slot ``s + 2``. The test at
a boundary is that the current slot number minus the bank's slot number,
modulo 256, is at least 2. This also covers skipped slot numbers, and it keeps
the weights of a slot from being used after its slot number wraps around. In
the cycle after the strobe, a bank of slot ``s`` that is being written or is
ready is freed, and counter 15 counts this, with or without granules in the
bank. A bank that the equalizer took for an RE of slot ``s`` and still holds
at that boundary is not matched to a new RE, and it is freed without being
counted once its REs have left. A bank taken by the equalizer is therefore
never counted by counter 15.

Data path
---------

Each RE is tagged with its slot context, allocation and granule. A whole RE
of a known slot whose source epoch equals its slot's epoch, in a PRB that an
enabled allocation covers, waits in a buffer of one symbol (``NRB_MAX x 12``
REs) until the weights of its slot are available. With the weights available
and the output ready, an RE leaves exactly 24 cycles after its last sample
beat is accepted in the full-size build (measured by ``make test-dn_rx``).

The output keeps ``tvalid`` high and the beat unchanged while
``m_axis_eq_tready`` is low. Backpressure stalls the data path and, once the
buffer is full, the sample input. ``s_axis_smp_tready`` is low only in reset
and in a cycle that starts with ``NRB_MAX x 12`` REs held behind the head of the
buffer, so no RE is ever lost. An RE is held from its last sample beat until it
moves to the head or is consumed as uncovered, whether or not it waits for
weights.

An RE of a near-singular granule is equalized with the floored weights and
carries ``NEAR_SINGULAR``. An RE whose granule is missing is output zeroed and
flagged ``EST_MISSING``.

REs of a known slot in PRBs that no enabled allocation covers, including REs
past the carrier when a ``tlast`` is missing, are consumed, counted and not
output.

The block does not report a symbol that is shorter or longer than the carrier
by itself. A short symbol shows only in the output ``tlast`` it causes, and a
long one only in counter 1, together with the uncovered PRBs. No bound is
placed on how far REs may run past the carrier.

Late release
~~~~~~~~~~~~

The deadline of an RE is the acceptance cycle of its symbol's first beat plus
the ``BUDGET`` of its own slot's table. If the oldest waiting RE reaches its
deadline while the weights are not available, that RE and every later RE with
the same slot tag, symbol index and deadline are output zeroed and flagged
``LATE``, even if the weights arrive while they leave. The first late RE is
offered to the equalizer in the deadline cycle. With the output ready and no
RE ahead of it, it is output 18 cycles later in the full-size build and 26
cycles later in the layout-size build (measured in the ``top/late`` simulation
of ``make test-top``, run with ``+bp=0``).

An RE without weights that reaches the head of the buffer after its deadline,
for example behind a long output stall, is released late at once, however long
it has waited, and one whose weights are available is equalized, unless an
earlier RE with the same slot tag, symbol index and deadline was released
late. The block keeps these three values for the last late RE only, so a late
release with other values ends this rule for the earlier ones.

An RE that still waits in the buffer when the bank of its slot expires, or
that arrives after the expiry, gets no weights, so it leaves ``LATE`` once its
deadline is reached. An RE whose bank expires after it has left the buffer
and before it starts in the equalizer is also output ``LATE``, possibly before
its deadline. REs start in the equalizer in arrival order, so once an RE has
left ``LATE`` this way, every later RE of its slot that waits for weights
leaves ``LATE`` too.

REs that do not wait
~~~~~~~~~~~~~~~~~~~~

An RE with an unknown slot tag is output whatever its PRB, including REs past
the carrier, without waiting for weights. Its data and SINR are zero, and its
flags are ``UNKNOWN_SLOT`` and, if it is truncated, ``TRUNCATED``. Its
allocation index and layer count are 0, its symbol index and slot tag are those
of its sample ``tuser``, and its epoch is the value of ``active_epoch`` in the
cycle after its last sample beat is accepted. Its ``tlast`` is high only when
it carried the sample ``tlast``.

An RE of a known slot whose source epoch differs from its slot's epoch is
still subject to PRB coverage. If covered, it is output without waiting for
weights, zeroed and flagged ``EPOCH_MISMATCH``, with the allocation index and
layer count of its allocation.

A ``tlast`` on a beat that is not the last of its RE truncates that RE. A
truncated RE is tagged like a whole RE, from its slot tag, the PRB and
subcarrier it would have had, and its source epoch. A truncated RE of a known
slot in a PRB that no enabled allocation covers is consumed and counted as
uncovered. Otherwise it is output in arrival order without waiting for
weights, zeroed and flagged ``TRUNCATED``, besides ``UNKNOWN_SLOT`` or
``EPOCH_MISMATCH`` where these apply. It does not carry ``LATE`` or
``EST_MISSING``. Because it carries ``tlast``, it is the last RE of its
allocation in that symbol.

Counters and interrupts
-----------------------

Counters are 32 bits and stop at 2^32 - 1. Each counter and interrupt source
has an event cycle ``e``, given below. A counter reads its new value from cycle
``e + 2``. An RE with several flags increments each matching counter, counter 9
and counter 23 add the number of granules or groups marked missing in one
step, and counter 15
increments by one at a boundary even when it frees both banks. In the table,
``d`` is the cycle in which a granule's first beat is judged, ``x`` the cycle
in which an intake closes, ``b`` a boundary cycle, ``w`` the cycle of a
register write and ``t`` the cycle of a commit or abort write.

.. list-table:: Counters
   :header-rows: 1

   * - i
     - Name
     - Counts
     - Event cycle ``e``
   * - 0
     - ``RE_OUT``
     - Output REs
     - Output handshake
   * - 1
     - ``RE_UNCOVERED``
     - Sample REs of a known slot in PRBs that no allocation covers, consumed and not output
     - ``c + 4``, with ``c`` the cycle of the RE's last sample beat
   * - 2
     - ``RE_LATE``
     - REs output with ``LATE``
     - Output handshake
   * - 3
     - ``RE_EPOCH``
     - REs output with ``EPOCH_MISMATCH``
     - Output handshake
   * - 4
     - ``RE_UNKNOWN``
     - REs output with ``UNKNOWN_SLOT``
     - Output handshake
   * - 5
     - ``RE_MISSING``
     - REs output with ``EST_MISSING``
     - Output handshake
   * - 6
     - ``GRAN_ACCEPTED``
     - Estimate granules accepted
     - The cycle after the intake takes the granule's last beat
   * - 7
     - ``GRAN_OLD``
     - Estimate granules dropped for an earlier, closed or unknown slot, or in progress at a close
     - ``d + 1``, or ``x + 1`` for a granule in progress
   * - 8
     - ``GRAN_ORDER``
     - Estimate granules dropped as out of order, repeated, beyond the list, of a disabled
       allocation or badly framed
     - ``d + 1``, or the cycle after the intake takes the beat that breaks the framing
   * - 9
     - ``GRAN_MISSING``
     - Listed granules marked missing
     - ``d + 1`` of the granule that skips ahead, or ``x + 1``
   * - 10
     - ``GRAN_EPOCH``
     - Estimate granules dropped for a source epoch mismatch
     - ``d + 1``
   * - 11
     - ``GRAN_SINGULAR``
     - Granules flagged near-singular
     - The cycle the granule's SINR and flags are written to its bank. This is not fixed at
       the ports, but it comes before the bank is ready.
   * - 12
     - ``SHADOW_LOCKED``
     - Shadow writes refused while locked
     - ``w + 1``
   * - 13
     - ``COMMIT_APPLIED``
     - Commits applied
     - ``b + 1``
   * - 14
     - ``COMMIT_REJECTED``
     - Commits rejected
     - ``t + V``
   * - 15
     - ``BANK_EXPIRED``
     - Weight banks expired
     - ``b + 1`` of the boundary of slot ``s + 2``
   * - 16
     - ``RE_EQUALIZED``
     - REs output equalized, that is with no flag that zeroes the RE
     - Output handshake
   * - 17
     - ``RE_ABORTED``
     - REs output with ``ABORTED``
     - Output handshake
   * - 18
     - ``GRAN_ABORTED``
     - Estimate granules of an aborted slot consumed and dropped
     - ``d + 1``, or ``t + 2`` for a granule in progress at the abort
   * - 19
     - ``ABORT_DONE``
     - Aborts completed
     - The last cycle in which ``ABORT`` reads 1
   * - 20
     - ``RE_TRUNCATED``
     - REs output with ``TRUNCATED``
     - Output handshake
   * - 21
     - ``COV_ACCEPTED``
     - Covariance entries accepted
     - The cycle after the intake takes the entry's last beat
   * - 22
     - ``COV_DROPPED``
     - Covariance entries dropped for any reason that counters 7, 8 and 10 count for a
       granule
     - As counters 7, 8 and 10
   * - 23
     - ``COV_MISSING``
     - Listed covariance groups marked missing
     - ``d + 1`` of the entry that skips ahead, or ``x + 1``
   * - 24
     - ``RE_COV_MISSING``
     - REs output with ``COV_MISSING``
     - Output handshake

.. list-table:: Interrupts
   :header-rows: 1

   * - Bit
     - Name
     - Set by
     - Event of counter
   * - 0
     - ``COMMIT_APPLIED``
     - A commit applied
     - 13
   * - 1
     - ``COMMIT_REJECTED``
     - A commit rejected
     - 14
   * - 2
     - ``LATE``
     - A late RE
     - 2
   * - 3
     - ``NEAR_SINGULAR``
     - A near-singular granule
     - 11
   * - 4
     - ``EST_ERROR``
     - An estimate granule or covariance entry dropped or marked missing
     - 7 to 10, 22 and 23
   * - 5
     - ``EPOCH_MISMATCH``
     - An RE with ``EPOCH_MISMATCH``
     - 3
   * - 6
     - ``SHADOW_LOCKED``
     - A shadow write refused
     - 12
   * - 7
     - ``UNKNOWN_SLOT``
     - An RE with ``UNKNOWN_SLOT``
     - 4
   * - 8
     - ``ABORT_DONE``
     - An abort completed
     - 19

The events of counters 0, 1, 5, 6, 15 to 18, 20, 21 and 24 set no status bit. An
interrupt source sets its status bit in the event cycle ``e`` of its
counter, and the bit reads 1 from cycle ``e + 1``. The bit is set whether or
not the source is enabled, because ``IRQ_ENABLE`` masks only ``irq``. Writing
1 to a status bit in cycle ``w`` clears it from cycle ``w + 1``, unless an
event of that source is in cycle ``w``. The set then wins and the bit
stays 1. ``irq`` is high in cycle ``n + 1`` when an enabled status bit reads 1
in cycle ``n``, so it follows an event, an ``IRQ_ENABLE`` write and an
``IRQ_STATUS`` clear by two cycles.

A ``CTR_CLEAR`` write in cycle ``w`` zeroes every counter and keeps the events
of cycle ``w`` and later. For every counter, a read accepted in cycle ``w`` or
``w + 1`` returns the count it would return without the clear, so a read in
cycle ``w + 1`` includes the events up to cycle ``w - 1``. From cycle ``w + 2``
each counter holds only the events from cycle ``w`` on. The write does not
change ``IRQ_STATUS`` or ``irq``.

Datapath abort
--------------

You stop the work in flight by writing 1 to ``ABORT`` bit 0. The write is
accepted in cycle ``t`` when no abort is in progress, and ``ABORT`` bit 0 reads
1 from cycle ``t + 1`` until the abort is complete. The slots whose boundary
came before cycle ``t`` and that are held as the current or the previous slot
context in cycle ``t`` are aborted. The tables, a commit that is validating or
pending, the epoch and the slot timing are not affected, and a slot whose
boundary is in cycle ``t`` or later runs normally.

In the weight path, the estimate intakes of the aborted slots close in cycle
``t + 1`` and do not open again. This close marks no granule missing and is not
counted. Every granule held between the estimate input and the weight banks is
discarded in cycle ``t + 1``, with every covariance entry held for inversion and
every inverse held for whitening, and every weight bank that the equalizer is not
reading is freed in that cycle without being counted. A bank that the
equalizer is reading is not matched to a new RE and is freed once its REs
have left. An estimate granule or covariance entry of an aborted slot whose last beat is
accepted in cycle ``t`` or later is consumed to its ``tlast``, dropped and counted with
counter 18, and raises no interrupt. A granule whose first beat comes in cycle
``t`` or later is judged after the abort, so a granule of a slot that is not
aborted is accepted as usual. A granule that was already being dropped for
another reason keeps that count only. ``s_axis_est_tready`` is never held low
for more than 64 cycles by an abort.

In the data path, an RE is aborted in either of these cases:

* Its last sample beat was accepted before cycle ``t``, it was not output in
  cycle ``t`` or earlier, and its slot tag named a slot context when it arrived.
* Its last sample beat is accepted in cycle ``t`` or later, and its slot tag
  names an aborted slot context in the cycle after that beat.

An aborted RE leaves without waiting for weights, in arrival order and with its
``tlast``. It is output zeroed with the flag ``ABORTED``. It keeps
``EPOCH_MISMATCH`` if it had it and carries no other flag, ``TRUNCATED``
included. No RE is dropped, REs in uncovered PRBs are consumed and counted as
usual, and a multi-beat RE is never split. Up to two REs whose last sample beat was accepted before cycle
``t``, the first two to leave after cycle ``t``, can leave unchanged, because
they had already passed the point where the output stage zeroes REs. An RE
with an unknown slot tag is not aborted. An RE of an aborted slot that arrives
after the abort has completed is still aborted, until its slot context is
gone.

The abort is complete when every RE whose last sample beat was accepted before
cycle ``t`` has been output or consumed as uncovered. From the second cycle
after the last of these REs is output, but not before cycle ``t + 4``,
``ABORT`` bit 0 reads 0 and interrupt status bit 8 reads 1. With no RE in the
block at cycle ``t`` this is cycle ``t + 4`` exactly. When the last of these REs
to arrive is consumed as uncovered, this cycle can be later, but not later than
cycle ``t + 6`` or the cycle given above, whichever is later.

With ``m_axis_eq_tready`` held high from cycle ``t``, the abort completes within
``(NANT / EQ_ANT_PER_CYCLE + 1) x NRB_MAX x 12 + 512`` cycles of ``t``, in IRC
mode as in MMSE mode, because the covariance inverter and the whitening unit
are cleared in cycle ``t + 1`` with the rest of the weight path, and because
the equalizer spends ``NANT / EQ_ANT_PER_CYCLE`` cycles on every zeroed RE.
An equalized RE takes twice as long where ``EQ_ANT_PER_CYCLE`` is 1 and
``NLAYER`` is even, and at most two REs leave unchanged after the abort, which
the 512 cycles cover.

Reset
-----

A reset clears all control state. Every register returns to the value in the
Reset column of the register map, so a commit that was validating or pending
is dropped. The epoch returns to 0, the slot contexts to unknown and the
weight banks to free. The REs and granules in the block are discarded and
never output. A reset during an abort ends it, and a register write or read
in progress gets no response.

One cycle with ``rst_n`` low is enough. Every unit clears its control state at
the first clock edge at which ``rst_n`` is low, and nothing is cleared in a
later cycle, so a longer reset has the same effect. In the table, ``r`` is the
first cycle with ``rst_n`` low and ``u`` the first cycle after ``rst_n``
rises, which is ``r + 1`` for a reset of one cycle.

.. list-table:: Outputs in reset
   :header-rows: 1

   * - Outputs
     - Cycle ``r``
     - Later cycles with ``rst_n`` low
     - Cycle ``u``
   * - ``s_axis_smp_tready``, ``s_axil_awready``, ``s_axil_wready``,
       ``s_axil_arready``
     - 0
     - 0
     - 1
   * - ``s_axis_est_tready``, ``m_axis_eq_tvalid``, ``s_axil_bvalid``,
       ``s_axil_rvalid``, ``irq``
     - 0
     - 0
     - 0
   * - ``active_epoch``, ``s_axil_bresp``, ``s_axil_rresp``, ``s_axil_rdata``
     - Not yet reset
     - 0
     - 0
   * - ``m_axis_eq_tdata``, ``m_axis_eq_tlast``, ``m_axis_eq_tuser``
     - Not defined
     - Not defined
     - Not defined

No port therefore takes or offers a transfer in reset. The register port and
the sample input can accept a transfer from cycle ``u``, so a read address, or
a write address and data that come together, valid in cycle ``u`` are accepted
in that cycle. The estimate input takes no beat before the cycle after the
first boundary, which is ``u + 1`` when the strobe comes in cycle ``u``, and
then accepts a granule once its slot has begun, as described under Estimate
intake. An RE or granule that was partly taken when the reset came is not
continued, so the first sample beat after the reset is the first beat of
subcarrier 0 of a new symbol, and the first estimate beat is the first beat of
a granule. The block has one clock and one reset input, so no
port resets a part of it alone. The datapath abort clears the work in flight
without a reset, as given under Datapath abort.

Requests that meet
------------------

Where two requests can meet on one register, table, bank or status bit in one
cycle, or a request meets the end of a state, the outcome is given by the
rules of an earlier section or by the second table below. The first table
names the section that decides each case of the first kind.

.. list-table:: Cases decided in earlier sections
   :header-rows: 1

   * - Requests
     - Section
   * - A register read in a boundary cycle
     - Registers, Configuration and commit
   * - A read and a write of one register in one cycle
     - Registers
   * - A counter read in or just after its event cycle
     - Counters and interrupts
   * - A ``CTR_CLEAR``, ``IRQ_STATUS`` or ``IRQ_ENABLE`` write that meets an event
     - Counters and interrupts
   * - Reads of ``COMMIT_STATUS`` and ``ESTIMATE`` at the end of validation
     - Configuration and commit
   * - An abort and a commit or a boundary
     - Datapath abort
   * - A sample RE whose last beat is accepted in a boundary cycle
     - Slot timing
   * - An estimate granule judged near a boundary or an intake close
     - Estimate intake
   * - An estimate granule judged near an abort
     - Estimate intake, Datapath abort
   * - A covariance entry and a granule of its group, a close, a commit that changes
       ``IRC`` or an abort
     - Covariance entries, Configuration and commit, Datapath abort

.. list-table:: Other requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Write to ``COMMIT`` while a commit is validating or pending, whatever its data and
       byte strobes
     - ``SLVERR``, no effect, not counted and no interrupt
   * - Commit write in a boundary cycle, with no commit validating or pending
     - The commit starts, and that boundary does not apply it. It is applied by the first
       boundary in cycle ``t + V`` or later.
   * - Boundary in cycle ``t + V - 1`` of a clean validation, the last cycle that reads
       state 1
     - The commit is not applied and stays pending for the next boundary
   * - Boundary in cycle ``t + V`` of a clean validation
     - The commit is applied
   * - Commit write in cycle ``t + V`` of a rejected commit, or in the cycle after the
       boundary that applies a commit
     - Accepted as a new commit
   * - Shadow write from cycle ``t`` to ``t + V - 1`` of a rejected commit, or from cycle
       ``t`` to the boundary cycle of an applied one, whatever its data and byte strobes
     - ``SLVERR``, shadow copy unchanged, counted with counter 12 and interrupt 6
   * - Shadow write in cycle ``t + V`` of a rejected commit, or in the cycle after the
       boundary that applies a commit
     - Accepted
   * - ``INTAKE_LEAD`` write in cycle ``w``
     - The lead close test uses the new value from cycle ``w + 1``, so a close that the
       new value causes comes in cycle ``w + 2`` at the earliest, and a lead close already
       reached stays
   * - Write to ``ABORT`` while an abort is in progress, including the last cycle in
       which ``ABORT`` reads 1, whatever its data and byte strobes
     - ``SLVERR``, no effect
   * - Write to ``ABORT`` in the first cycle in which it reads 0
     - Starts a new abort
   * - Producer release and consumer acquire of one bank in one cycle
     - Not granted, because the bank is ready for the consumer from the next cycle
   * - Consumer release and producer acquire in one cycle
     - Not granted with the released bank, because it is free from the next cycle
   * - Expiry of a bank and a consumer acquire of it in one cycle
     - The bank is freed and not granted
   * - Expiry of a bank and its release by the producer in one cycle
     - The bank is freed and counted with counter 15, and the slot holds no bank
   * - Expiry of a bank and its release by the consumer in one cycle
     - The bank is freed and not counted
   * - Any bank acquire in cycle ``t + 1`` of an abort
     - Not granted
   * - Abort write in the boundary cycle of slot ``s + 2``, while a bank of slot ``s`` is
       being written or is ready
     - The bank expires in cycle ``t + 1``, the cycle in which the abort frees it, and it is
       counted with counter 15
   * - Strobe while ``rst_n`` is low
     - Ignored
   * - Strobe in the first cycle after ``rst_n`` rises
     - Taken as usual
