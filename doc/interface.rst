Interface
=========

Dunite-MMSE is one synchronous block on a single clock ``clk`` with one
synchronous active-low reset ``rst_n``. You feed it frequency-domain antenna
samples and per-granule channel estimates on two AXI4-Stream inputs, and it
returns equalized layer symbols with their SINR on one AXI4-Stream output. You
configure it through an AXI4-Lite register port, and you mark symbol and slot
boundaries with a strobe. Arithmetic is defined in the Arithmetic chapter.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Meaning
   * - ``NANT``
     - 8, 16, 24, 32
     - Receive antennas
   * - ``NLAYER``
     - 2 to 8
     - Largest layer count of an allocation
   * - ``NRB_MAX``
     - 25 to 273
     - Largest carrier in resource blocks (PRBs)
   * - ``EQ_ANT_PER_CYCLE``
     - 1, 2, 4, 8, 16
     - Antennas the equalizer takes per cycle, dividing ``NANT``
   * - ``GRAM_MACS``
     - 1 to 32
     - Complex multipliers of the Gram unit, dividing ``NANT``
   * - ``FILT_MACS``
     - 1 to 64
     - Complex multipliers of the filter unit
   * - ``INV_II``
     - 1, 2, 4, 8, 64
     - Cycles per granule per inverter step

``NANT * NLAYER`` must be a multiple of 16, so that a granule is a whole
number of beats. Only throughput depends on the last four. The full-size build
uses 32, 8, 273, 16, 32, 64 and 1, and the layout size 8, 4, 25, 1, 1, 1 and 64.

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
   * - ``s_axis_smp_t*``
     - in
     - 512
     - Antenna samples: ``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tuser`` (16)
   * - ``s_axis_est_t*``
     - in
     - 512
     - Channel estimates: ``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tuser`` (32)
   * - ``m_axis_eq_t*``
     - out
     - 256
     - Equalized symbols: ``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tuser`` (160)
   * - ``s_axil_*``
     - in/out
     - 32
     - AXI4-Lite slave with a 12-bit byte address, ``wstrb``, ``bresp`` and ``rresp``
   * - ``sym_strobe``
     - in
     - 1
     - One-cycle pulse at the start of every symbol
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
     - Epoch of the configuration in force for the current slot
   * - ``irq``
     - out
     - 1
     - OR of the enabled interrupt status bits

The AXI4-Stream ports carry no ``tkeep`` or ``tstrb``. Every beat is whole.

Slot timing
-----------

A cycle with ``sym_strobe`` high and ``sym_index == 0`` is a slot boundary. The
slot that starts there is named by ``slot_num``. The block keeps two slot
contexts: the current slot and the previous slot, each with its slot number,
its epoch and its table (the active table for the current slot, the previous
table for the slot before). From the cycle after a boundary the slot that just
ended becomes the previous slot. A sample or an estimate is matched to a
context by its slot tag. A tag that names neither is unknown.

``active_epoch`` is the epoch of the current slot. It changes in the cycle
after a boundary that applies a commit. Sources of samples and estimates tag
their data with the epoch they believe is in force, so that data prepared for
another table is recognized.

Streams
-------

Samples
~~~~~~~

A beat carries 16 antennas. Antenna ``a`` of a resource element (RE) is in beat
``a / 16`` at lane ``a % 16``. Lane ``j`` holds I in bits ``32j+15:32j`` and Q in
bits ``32j+31:32j+16``. One RE takes ``ceil(NANT / 16)`` beats, and lanes past
``NANT`` in its last beat are ignored. A symbol carries every RE of the
configured carrier, ``nrb * 12`` REs in ascending subcarrier order, and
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
the first beat.

A ``tlast`` ends the symbol, and the next beat is subcarrier 0 of a new symbol.
The RE that carries ``tlast`` is the last of its allocation in the output. REs
past the carrier (a missing ``tlast``) are consumed and counted as uncovered.

A ``tlast`` on a beat that is not the last of its RE truncates that RE. A
truncated RE is tagged like a whole RE, from its slot tag, the PRB and
subcarrier it would have had, and its source epoch. In a PRB that no enabled
allocation covers it is consumed and counted as uncovered. Otherwise it is
output in arrival order without waiting for weights, zeroed and flagged
``TRUNCATED``, besides ``UNKNOWN_SLOT`` or ``EPOCH_MISMATCH`` where these
apply. It never carries ``LATE`` or ``EST_MISSING``. Because it carries
``tlast``, it is the last RE of its allocation in that symbol and its output
beat has ``tlast`` high. Counter 20 counts it.

Estimates
~~~~~~~~~

A granule is one ``NANT x NLAYER`` complex matrix, whatever the allocation's
layer count. Matrix entry ``e = antenna * NLAYER + layer`` is in beat
``e / 16`` at lane ``e % 16``, with the lane layout of the samples, so a
granule takes ``NANT * NLAYER / 16`` beats. ``tlast`` marks its last beat.
Entries of layers at or above the allocation's layer count are ignored.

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
     - Granule index within the allocation, ascending PRB
   * - 31:25
     - Reserved, ignored

``tuser`` is sampled on the first beat of a granule. A granule whose ``tlast``
comes early or late is dropped, counted as an order error, and the block
resynchronizes on the next ``tlast``. While the first beat of a granule names a
slot that has not begun, ``s_axis_est_tready`` stays low, so ``tready`` depends
on ``tuser`` in that cycle.

Output
~~~~~~

One beat is one RE. Layer ``l`` holds I in bits ``32l+15:32l`` and Q in bits
``32l+31:32l+16``, and layers at or above the allocation's layer count are
zero. ``tlast`` marks the last RE of an allocation within a symbol. REs leave
in the order their samples arrived.

.. list-table:: Output ``tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 127:0
     - SINR of layer ``l`` in bits ``16l+15:16l`` (format in the Arithmetic chapter)
   * - 131:128
     - Epoch of the RE's slot
   * - 139:132
     - Flags
   * - 143:140
     - Allocation index
   * - 147:144
     - Symbol index
   * - 155:148
     - Slot tag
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
     - The sample's source epoch, or the bank's epoch, differs from the RE's slot epoch. The RE is zeroed.
   * - 3
     - ``LATE``
     - The RE waited one symbol budget without weights. The RE is zeroed.
   * - 4
     - ``UNKNOWN_SLOT``
     - The slot tag names neither context. The RE is zeroed.
   * - 5
     - ``ABORTED``
     - The RE belongs to a slot that a datapath abort ended. The RE is zeroed.
   * - 6
     - ``TRUNCATED``
     - A sample ``tlast`` truncated the RE. The RE is zeroed.

A zeroed RE has all data and every SINR field at zero. A flag is set only on
the REs it applies to.

Registers
---------

The register port is AXI4-Lite with 32-bit data and a 12-bit byte address. It
takes one write and one read at a time. A write's address and data may arrive
in either order or together, and the write takes effect in the cycle both have
been accepted. Byte strobes are honored on read-write registers. Reserved bits
read as zero and ignore writes.

An access to an address not listed below gets ``SLVERR``, as does an address
whose two low bits are not zero and a write to a read-only register. A read of
a write-only register returns zero with ``OKAY``. ``COMMIT``, ``CTR_CLEAR`` and
``ABORT`` act only when byte lane 0 is strobed, and a write to ``IRQ_STATUS``
clears only bits in strobed byte lanes. Read data is taken in the
cycle the read address is accepted, and the port takes a new request in the
same cycle as the previous response handshake.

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
   * - 0x010
     - ``COMMIT``
     - WO
     - 0
     - [0] write 1 to request a commit
   * - 0x014
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [1:0] state (0 idle, 1 validating, 2 pending), [7:4] last result code,
       [11:8] allocation index of the last rejection, [16] a result exists
   * - 0x018
     - ``SLOT_STATUS``
     - RO
     - 0
     - [3:0] active epoch, [15:8] current slot number, [16] a boundary has been seen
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
     - [8:0] interrupt status
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [8:0] interrupt enable
   * - 0x028
     - ``CTR_CLEAR``
     - WO
     - 0
     - [0] write 1 to clear every counter
   * - 0x02C
     - ``ABORT``
     - RW
     - 0
     - [0] write 1 to request a datapath abort, reads 1 while an abort is in progress
   * - 0x030
     - ``INTAKE_LEAD``
     - RW
     - 2048
     - [15:0] cycles before a late release at which the estimate intake is closed
   * - 0x040
     - ``SH_NRB``
     - RW, shadow
     - ``NRB_MAX``
     - [8:0] carrier size in PRBs
   * - 0x044
     - ``SH_BUDGET``
     - RW, shadow
     - 11880
     - [15:0] symbol budget in cycles
   * - 0x048
     - ``SH_DET_FLOOR``
     - RW, shadow
     - 16
     - [23:0] determinant floor ``F``
   * - 0x04C
     - ``SH_OUT_SHIFT``
     - RW, shadow
     - 12
     - [4:0] output scale
   * - 0x050 to 0x05C
     - ``ACT_NRB`` to ``ACT_OUT_SHIFT``
     - RO
     - as above
     - Active copy of the four registers above, in the same order
   * - 0x080 + 4i
     - ``CTR[i]``, i = 0 to 20
     - RO
     - 0
     - Counter ``i``, the last one (counter 20) at 0x0D0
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
     - Fields
   * - 0
     - [0] ``EN``, [7:4] ``LAYERS`` (1 to 8), [9:8] ``GRAN`` (0 for 1 PRB, 1 for 2, 2 for 4), [24:16] ``PRB_START``
   * - 1
     - [8:0] ``PRB_COUNT``
   * - 2
     - [31:0] ``NOISE_VAR``, noise variance in sample LSB squared
   * - 3
     - [31:0] ``ANT_MASK``, bit ``k`` enables antenna ``k``, bits at or above ``NANT`` ignored

Counters are 32 bits and saturate at the largest value. They follow their
events by two cycles, and an event in the cycle of a clear is counted after the
clear. An RE with several flags increments each matching counter.

.. list-table:: Counters
   :header-rows: 1

   * - i
     - Counts
   * - 0
     - Output REs
   * - 1
     - Sample REs in PRBs that no allocation covers, consumed and not output
   * - 2
     - REs output late
   * - 3
     - REs output with ``EPOCH_MISMATCH``
   * - 4
     - REs output with ``UNKNOWN_SLOT``
   * - 5
     - REs output with ``EST_MISSING``
   * - 6
     - Estimate granules accepted
   * - 7
     - Estimate granules dropped for an earlier or unknown slot
   * - 8
     - Estimate granules dropped as out of order, repeated, beyond the list or badly framed
   * - 9
     - Listed granules marked missing
   * - 10
     - Estimate granules dropped for a source epoch mismatch
   * - 11
     - Granules flagged near-singular
   * - 12
     - Shadow writes refused while locked
   * - 13
     - Commits applied
   * - 14
     - Commits rejected
   * - 15
     - Weight banks expired
   * - 16
     - REs output equalized, that is with no flag that zeroes the RE
   * - 17
     - REs output with ``ABORTED``
   * - 18
     - Estimate granules of an aborted slot consumed and dropped
   * - 19
     - Aborts completed
   * - 20
     - REs output with ``TRUNCATED``

.. list-table:: Interrupts
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - A commit applied
   * - 1
     - A commit rejected
   * - 2
     - A late RE
   * - 3
     - A near-singular granule
   * - 4
     - An estimate granule dropped or marked missing (counters 7 to 10)
   * - 5
     - An RE with ``EPOCH_MISMATCH``
   * - 6
     - A shadow write refused
   * - 7
     - An RE with ``UNKNOWN_SLOT``
   * - 8
     - An abort completed

Writing 1 to a status bit clears it. An event sets a bit in the cycle before
the bit first reads 1, and a clear accepted in that cycle leaves the bit set. A
clear accepted in the first cycle in which the bit reads 1 clears it. ``irq`` is registered and is the OR of the enabled status bits.

Configuration and commit
------------------------

You write a new configuration into the shadow copy (``SH_*`` registers and
``SH_DESC``) and then write 1 to ``COMMIT``. The block then validates the
shadow copy and, if it is clean, applies it at a slot boundary.

The commit write is accepted in cycle ``t`` if no commit is validating or
pending, and from cycle ``t`` the shadow copy is locked. Writes to it get
``SLVERR`` and are counted up to and including the cycle in which the commit is
applied or rejected, and are accepted again from the next cycle. A write to
``COMMIT`` while a commit is validating or pending also gets ``SLVERR``, without
being counted. Because the shadow copy cannot change, the table that is applied
is the table that was validated.

Validation takes ``V = 320`` cycles and ends in cycle ``t + V``. It reports
the first fault it finds, checking the global fields first and then each
enabled allocation in index order. For one allocation the order is illegal
field, PRB range, layers, then overlap with a lower-index enabled allocation.
Only a table that passes all of these reaches the budget check, which compares
the cycle estimate of the Arithmetic chapter with ``BUDGET``.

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
     - ``NRB`` is 0 or above ``NRB_MAX``, ``BUDGET`` is 0, ``DET_FLOOR`` is 0 or at least 2^23
       (allocation index 0), or an enabled allocation has ``LAYERS`` 0 or above ``NLAYER``,
       ``GRAN`` 3, or ``PRB_COUNT`` 0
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
     - The cycle estimate of the slot's weight path is above ``BUDGET`` (allocation index
       of the first allocation at which the running estimate exceeds it)

``COMMIT_STATUS`` reads state 1 (validating) up to cycle ``t + V - 1`` and the
result from cycle ``t + V``. A clean result sets code 0 and keeps the
allocation index of the last rejection. A rejected commit sets the code and
allocation index in ``COMMIT_STATUS``, raises interrupt 1 and unlocks the
shadow copy. The active table stays in force, whatever the code. A clean
commit becomes pending in cycle ``t + V``. A validation that reaches the
budget check, with code 0 or 5, writes its estimate into ``ESTIMATE`` in cycle
``t + V``. A validation that stops at codes 1 to 4 leaves ``ESTIMATE``
unchanged.

Antenna masks are part of the table like every other field. A mask written to
the shadow copy takes effect at the boundary that applies the commit, and the
data path keeps the old mask up to that boundary.

A pending commit is applied by the first boundary strobe in cycle ``t + V`` or
later. In that one cycle the previous table takes the active table, the active
table takes the shadow table, and the epoch increments, wrapping from 15 to 0.
A boundary strobe earlier than ``t + V`` leaves the commit to the following
boundary, whole. A slot therefore never runs under two tables. At a boundary
with no pending commit the previous table still takes the active table.

From the cycle after the boundary, the ``ACT_*`` registers, ``SLOT_STATUS`` and
``active_epoch`` show the new state. A read of an ``ACT_*`` register accepted
in the boundary cycle returns the old table.

A disabled allocation holds no granules. The granule list of a slot is its
enabled allocations in index order, each in
ascending PRB order. Allocation ``a`` holds ``ceil(PRB_COUNT / granularity)``
granules, and its first granule's list position is the sum of the granule counts
of the lower-index enabled allocations. A granule covers ``granularity`` PRBs
from ``PRB_START + index * granularity``, and the last one may cover fewer.

Estimate intake
---------------

The block takes the estimates of one slot at a time, in slot order. The intake
of slot ``s`` opens at its boundary, or when the intake of the slot before
closes, whichever is later.

* A granule tagged with the open intake slot is accepted, if its source epoch
  equals the slot's epoch. Otherwise it is dropped and counted.
* A granule tagged with the current slot while the previous slot's intake is
  still open closes that intake first and is then taken by the current slot's.
* A granule tagged with a later slot (tag minus current slot, modulo 256, from 1
  to 127) waits with ``tready`` low until its slot begins.
* Any other granule is dropped and counted.

A granule with the wrong source epoch leaves its list position open, so a
correct copy can still be accepted. A granule that is in progress when its
intake closes is consumed to its ``tlast`` and counted with counter 7, as is any
granule of a slot whose intake has closed.

Within a slot, granules must arrive in list order. A granule that skips ahead
marks the skipped granules missing at once. A granule whose list position is
not above the last accepted one, whose allocation is disabled, or whose index
is beyond its allocation is dropped and counted.

The intake of slot ``s`` closes at the earliest of these events: its last listed
granule is accepted or skipped; one symbol budget of slot ``s`` has passed since
the last beat of its last accepted granule (this timer starts with the first
accepted granule); the lead close of slot ``s`` described below; a granule of a
later slot arrives as above; or the boundary of slot ``s + 2``. A slot with no
enabled allocation closes its intake as soon as it opens. An estimate that
arrives before the first boundary after reset waits. Granules still outstanding
are then marked missing, and the weights of the slot are released to the data
path once its accepted granules are computed.

The lead close is set by the first RE of slot ``s`` that waits for weights,
that is the first sample RE tagged with slot ``s`` that is stored in the symbol
buffer with its source epoch equal to the slot's epoch, is not truncated and is
not aborted. Let ``c`` be the cycle in which its last sample beat is accepted
and ``D`` the deadline of its symbol (see Data path). The lead close takes
effect in cycle ``max(D - INTAKE_LEAD, c + 2)``, whichever REs of slot ``s``
have left by then. A granule of slot ``s`` whose last beat is accepted before
that cycle is taken, and one whose last beat is accepted in that cycle or later
is dropped and counted with counter 7. When ``INTAKE_LEAD`` is not below the
symbol budget, the lead close is therefore in cycle ``c + 2``. If that cycle
comes before the intake of slot ``s`` opens, the intake closes as soon as it
opens.

Weight banks
------------

Weights are kept in two banks. A bank holds the weights, exponents, SINR and
flags of one slot, tagged with that slot's number and epoch. An RE is
equalized only with a bank whose slot and epoch equal the RE's own. At the
boundary of slot ``s + 2``, a bank of slot ``s`` that the data path is not using
is freed. A bank still in use at that boundary is never matched to a new RE and
is freed once its REs have left. The test at a boundary is that the current
slot number minus the bank's slot number, modulo 256, is at least 2, which also
covers skipped slot numbers. Counter 15 counts banks freed this way from the
producer or from the ready state. The weights of a slot therefore cannot be
used after its slot number wraps around.

Data path
---------

Each RE is tagged with its slot context, allocation and granule. REs in PRBs
that no enabled allocation covers are consumed, counted and not output. An RE
with an unknown slot tag, or with a source epoch that differs from its slot's
epoch, is output zeroed and flagged.

Every other RE waits in a buffer of one symbol (``NRB_MAX x 12`` REs) until the
weights of its slot are available. The deadline of a symbol is its first beat's
acceptance cycle plus the symbol budget of its slot's table. If the oldest
waiting RE reaches its deadline while the weights are not available, that RE
and every later RE of its symbol are output zeroed, flagged ``LATE``, with SINR
0, even if the weights arrive while they leave. The first late RE is offered to
the equalizer in the deadline cycle. An RE that reaches the head of the buffer
after its deadline, for example behind a long output stall, is released late
at once, however long it has waited. REs leave in arrival order.
``s_axis_smp_tready`` is low only in reset and when ``NRB_MAX x 12`` REs are
waiting, so no RE is ever lost.

An RE with an unknown slot tag is output, whatever its PRB, with allocation
index 0, layer count 0, the current slot's epoch, and ``tlast`` only on the
RE that carried the input ``tlast``. An RE whose source epoch differs is still
subject to PRB coverage and leaves without waiting for weights.

With the weights available and the output ready, an RE leaves exactly 24 cycles
after its last sample beat is accepted at the full-size build (measured by
``make test-dn_rx``).

An RE whose granule is missing is output zeroed and flagged ``EST_MISSING``.
An RE of a near-singular granule is equalized with the floored weights and
carries ``NEAR_SINGULAR``.

``m_axis_eq`` follows AXI4-Stream rules: ``tvalid`` is never withdrawn and
the beat does not change while ``tready`` is low. Backpressure stalls the data
path and, once the buffer is full, the sample input.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Commit write accepted in a boundary cycle, or in the cycle before
     - Validation cannot have ended, so the commit is applied at a later boundary, whole
   * - Shadow write during validation or while a commit is pending
     - ``SLVERR``, counted, shadow copy unchanged
   * - Shadow write in the first cycle after an apply or a rejection
     - Accepted
   * - Read of an ``ACT_*`` register or ``ACT_DESC`` in the boundary cycle that swaps the table
     - Returns the old table
   * - AXI4-Lite read and write of one register accepted in the same cycle
     - The read returns the value before the write
   * - Interrupt status bit set by an event and cleared by a write in the same cycle
     - Stays set
   * - Weight bank requests of the producer and the consumer in one cycle
     - Both are served, because the producer takes only free banks and the consumer only ready ones.
       A bank that becomes ready is visible to the consumer from the next cycle.
       A bank that expires in the cycle the consumer requests it is freed and not granted.
   * - Abort accepted while a commit is validating or pending
     - The commit goes on unchanged and is applied at a boundary as usual
   * - Abort accepted in a boundary cycle
     - The slots begun before that boundary are aborted, the slot that starts there runs normally
   * - Write to ``ABORT`` while an abort is in progress
     - ``SLVERR``, no effect
   * - Abort with no slot begun, or with no RE in the block
     - Completes within 6 cycles of ``t``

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
discarded in cycle ``t + 1``, and every weight bank that the equalizer is not
reading is freed in that cycle. A bank that the equalizer is reading is never
matched to a new RE and is freed in the same way as an expired bank. An
estimate granule of an aborted slot whose last beat is accepted in cycle ``t``
or later is consumed to its ``tlast``, dropped and counted with counter 18, and
raises no interrupt. A granule whose first beat comes in cycle ``t`` or later is
judged after the abort, so a granule of a slot that is not aborted is accepted
as usual. A granule that was already being dropped for another
reason keeps that count only.

In the data path, an RE is aborted in either of these cases:

* its last sample beat was accepted before cycle ``t``, it had not been output
  by then, and its slot tag named a slot context when it arrived;
* its last sample beat is accepted in cycle ``t`` or later, and its slot tag
  names an aborted slot context in the cycle after that beat.

An aborted RE leaves without waiting for weights, in arrival order and with its
``tlast``. It is output zeroed with SINR 0 and the flag ``ABORTED``. It keeps
``EPOCH_MISMATCH`` if it had it and carries no other flag. No RE is dropped,
REs in uncovered PRBs are consumed and counted as usual, and a multi-beat RE is
never split. Up to two REs, the first to leave after ``t``, can leave unchanged,
because they had already passed the point where the output stage zeroes REs. An
RE of an aborted slot that arrives after the abort has completed is still
aborted, until its slot context is gone.

The abort is complete when every RE whose last sample beat was accepted before
cycle ``t`` has been output or consumed as uncovered. From the second cycle
after the last of these REs is output, but not before cycle ``t + 4``,
``ABORT`` bit 0 reads 0 and interrupt status bit 8 reads 1, and counter 19
increments one cycle later. When the last of these REs are consumed as
uncovered, or none is left, this happens by cycle ``t + 6``. With
``m_axis_eq_tready`` held high from cycle ``t``, the abort completes within
``(NANT / EQ_ANT_PER_CYCLE + 1) x NRB_MAX x 12 + 512`` cycles of ``t``, because
the equalizer spends ``NANT / EQ_ANT_PER_CYCLE`` cycles on every zeroed RE.
An equalized RE takes twice as long where ``EQ_ANT_PER_CYCLE`` is 1 and
``NLAYER`` is even, and at most two REs leave unchanged after the abort, which
the 512 cycles cover. ``s_axis_est_tready`` is never held low for more than 64 cycles by an
abort. A reset during an abort ends it.

Reset
-----

A reset clears all control state, returns the tables to their reset values,
the epoch to 0, the slot contexts to unknown, the weight banks to free, the
counters and interrupt status to 0 and the sample buffer to empty. While
``rst_n`` is low, ``s_axis_smp_tready``, ``s_axis_est_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and
``m_axis_eq_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low.
The register port and the sample input can accept a transfer in the first
cycle after ``rst_n`` rises. The estimate input accepts a granule once its slot
has begun, as described under estimate intake. The block has one clock and one
reset, so no part of it is reset alone.
