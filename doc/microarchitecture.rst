Microarchitecture
=================

The block has two halves that meet only in the weight banks. The weight path
turns one slot's channel estimates into per-granule unbiased MMSE weights and
SINR. The data path buffers antenna samples, equalizes each RE with the weights
of its own slot and sends the layer symbols to the demapper. A control plane
holds the registers, the slot timing and the commit of new configurations.

.. code-block:: text

   estimates --> dn_hin --> dn_gram --> dn_inv --> dn_filt --> dn_wbank --> dn_eq --> dn_out --> symbols
                   |                                  ^          (2 banks)     ^
                   +----------- H store --------------+                        |
   samples  ------------------------------------------------------> dn_rx -----+
   AXI4-Lite --> dn_cfg <--> dn_slot <-- strobe                               irq <-- dn_out
                   |
                   +-------> dn_seq (validation, granule list, block plan)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``dn_cfg``
     - AXI4-Lite slave, shadow, active and previous slot configurations, commit lock and status
   * - ``dn_slot``
     - Boundary detection, commit apply, epoch, current and previous slot contexts
   * - ``dn_seq``
     - Commit validation in a fixed number of cycles, granule list and block plan
   * - ``dn_hin``
     - Estimate intake by slot, granule placement, masking, block exponent, granule store
   * - ``dn_gram``
     - Upper triangle of ``A = H^H H + sigma^2 I``, normalization and padding
   * - ``dn_inv``
     - Step engine with two INV2, four MUL2 and two ADD2 units, rings and feedback banks
   * - ``dn_filt``
     - ``G = A^-1 H^H``, gain, SINR, unbiased weights, H store, bank producer
   * - ``dn_wbank``
     - Two weight banks with the exclusive acquire and release handshake and expiry
   * - ``dn_rx``
     - Sample intake, RE tagging, one-symbol buffer, late release
   * - ``dn_eq``
     - Complex MAC lanes, exponent and output scale, bank consumer
   * - ``dn_out``
     - Output skid buffer, counters and interrupt

Units are connected by SystemVerilog interfaces with modports (``rtl/dn_*_if.sv``),
and the top level ``dn_top`` has flat ports.

Weight path
-----------

``dn_hin`` takes one estimate beat per cycle, so a full-size granule (32
antennas by 8 layers) arrives in 16 cycles. It checks the granule's slot,
epoch and list position on the first beat, writes the masked beats into the H
store of ``dn_filt`` as they arrive, and keeps two granules in flops. The block
exponent is found while the granule arrives, and ``dn_gram`` reads normalized
columns from the store.

``dn_gram`` computes one entry of the upper triangle per cycle over 32 antennas
at full size, so an 8-layer granule takes 36 cycles and a 1- or 2-layer granule
3 cycles. It has ``GRAM_MACS`` complex multipliers and spends
``NANT / GRAM_MACS`` cycles on an entry, so with one multiplier at ``NANT = 8``
a 4-layer granule takes 80 cycles (``make test-dn_gram``). Products are exact,
the sums use an adder tree, and the normalization shift and rounding have their
own stages. The entries wait in a FIFO of three granules and eight more entries
(116 at full size). A build whose FIFO would fit under the 4,096-bit flop limit
of the layout flow gets 64 entries instead, so that the FIFO maps to two
``fakeregfile_64x64`` macros. A granule's entries are written row by row into
the inverter's input ring of 64 granules.

``dn_inv`` forms blocks of up to 32 granules and runs each block through the
steps of its program. A step issues one granule every ``INV_II`` cycles and
takes ``n * INV_II + alpha`` cycles for ``n`` granules, where alpha is the
fixed depth of the unit chain. The step table, the interconnect and the
feedback banks serve the P = 2, 4 and 8 programs, and only P = 2 runs through
the filter in this release. A build carries only the programs its ``NLAYER``
can need. Each operand that a step takes from the rings, the feedback banks or
an earlier unit reaches its unit through a fixed-length delay line, so only
valid bits and the step number travel through flops. They move once per
window of ``INV_II`` cycles, each with the phase of its issue in the window,
because issues are at least ``INV_II`` cycles apart and a window holds at most
one. A stage of the datapath finds its granule by window and phase, so the
control of a datapath of alpha cycles takes about alpha / ``INV_II`` words of
flops. Inverses go to an output ring of 64 granules.

The input ring keeps one row per granule slot. The inverter gathers the
entries of a granule in a staging register as ``dn_gram`` writes them, one
granule at a time, and writes the whole row, with the determinant floor, in
the cycle after the commit. The row is read in one cycle at issue. Both rings
stay 64 granules deep at every size, because ``dn_gram`` and ``dn_seq`` count
the input ring at that depth and the output ring is then never the tighter of
the two. Their rows are far wider than 64 bits, so they always map to
register-file macros. Both rings are read in every cycle, because the fetch
and the filter take read data only in the cycle after the read.

Every 24-bit multiply in MUL2 and INV2 is split into two partial products
against the halves of its second factor, which are added in the next stage.
``INV_II`` narrows the units as well as the issue rate. At ``INV_II = k`` up to
8 a MUL2 forms its eight complex product terms over k cycles with 8 / k lanes,
an ADD2 aligns and adds its eight components over k cycles, and an INV2
spreads its three determinant products over up to three cycles and its four
adjugate products over up to four. The results are gathered and normalized
once all phases are in. Each phase adds one cycle to its unit's latency.

From ``INV_II = 64`` (``SERIAL_II`` in ``dn_inv_pkg``) each unit holds the
operands of a granule and runs them through a single lane (``dn_mul2_serial``,
``dn_add2_serial`` and ``dn_inv2_serial``). A MUL2 forms the 64 partial
products of a granule on one 25 x 13 bit multiplier and adds the eight of each
component into its sum. An ADD2 aligns, rounds and adds one operand component
per cycle, 24 in all. An INV2 uses one 26 x 14 bit multiplier, two cycles per
product, in turn for the three determinant products, the four products of the
two Newton-Raphson iterations and the four adjugate products. In all three the
components are then normalized and clamped one per cycle (``dn_inv_snorm``). A
unit in this form takes a new granule at most once every 64 cycles. Builds
between 8 and 64 use the ``INV_II = 8`` form.

Alpha is the two fetch cycles plus the latencies of the eight units in chain
order, and ``alpha_of`` in ``dn_inv_pkg`` computes it for a given ``INV_II``.
``make test-dn_inv`` checks every latency of the table below on each result
of the unit bench.

.. list-table::
   :header-rows: 1

   * - ``INV_II``
     - INV2 latency
     - MUL2 latency
     - ADD2 latency
   * - 1
     - 19
     - 9
     - 9
   * - 2
     - 21
     - 10
     - 10
   * - 4
     - 24
     - 12
     - 12
   * - 8
     - 24
     - 16
     - 16
   * - 64
     - 49
     - 78
     - 40

Because granules enter the datapath at most once every ``INV_II`` cycles, a
delay line of ``d`` cycles keeps one word per ``INV_II`` cycles of delay. A
line of at most ``INV_II`` cycles is a single register that loads on its write
enable. A longer line is a circular RAM of ``(d + 2 INV_II - 2) / INV_II``
words in integer division, rounded up to a power of two, with its own read and
write address counters. A RAM line that would fit under the 4,096-bit flop
limit of the layout flow but is wider than 128 bits gets 32 words, so that it
maps to register-file macros. The interconnect decodes every operand select,
result select and write enable from the step number one stage before it is
used. No shared counter or step register therefore drives a wide select or a
delay-line address directly.

A new block starts as soon as the block before it has issued its last granule,
whatever the two programs are. When the next block is already formed and the
output ring has room for it, its first result write follows the last result
write of the block before it by at most ``INV_II + 1`` cycles (2 cycles at full
size and 65 at the layout size, checked on every block change by
``make test-dn_inv``).

``dn_filt`` keeps up to eight granules in flight (sixteen in builds with fewer
than eight antenna groups, and fewer in narrow builds, described below), each
in one entry of its context registers and row buffers. Its front end (``dn_filt_load``) reads the used upper blocks of
the inverse from the output ring, one block per cycle, in two sweeps. The
first sweep finds the row exponent of each block row. The second aligns each
block to the row exponent of its own rows and, conjugated, to that of its
mirror rows, so the P x P inverse is assembled in flops. A single block (P =
2) is read once. The front end loads the next granule while pass one runs the
previous one.

Pass one (``dn_filt_pass1``) forms ``G = A^-1 H^H`` and the row shifts, pass
two (``dn_filt_pass2``) the normalized rows and ``beta = diag(G H)``, the gain
stage (``dn_filt_gain``) both reciprocals and the SINR, one layer per cycle,
and pass three (``dn_filt_pass3``) writes the unbiased 18-bit weights and then
the granule's meta word into the bank. Each pass takes one antenna group per
cycle, which is one antenna at full size. When the entries of a group do not
divide the 16-entry estimate beat (``NLAYER`` = 6), a group can run over a
beat boundary. Pass one then reads the beat that holds the group's last entry
and takes its first entries from the beat read in the cycle before, so the
rate stays at one group per cycle.

A build with fewer filter MACs than ``NLAYER^2`` is narrow, and its passes
take one antenna over several cycles. Each pass one cycle forms ``R`` rows of
``G`` over ``T`` of the ``NLAYER`` terms, where ``R * T`` is at most
``FILT_MACS`` and both divide ``NLAYER``, and a block of rows is accumulated
over its ``NLAYER / T`` term cycles. With ``FILT_MACS = 1`` at four layers
this is one complex product per cycle and 16 cycles per antenna. Passes two
and three take one block of ``R`` rows per cycle. The gain stage has no
reciprocal pipeline of its own. A serial unit (``dn_recip_serial``) runs the
Newton-Raphson steps of ``dn_recip`` on one 26 x 13 multiplier, low half then
high half, and then forms the product of the result with a second operand on
the same multiplier, which gives the exact results of the wide stage. Each
layer takes two runs, the gain reciprocal with the weight magnitude and then
the complement reciprocal with the SINR product, so layers are issued 22
cycles apart. A narrow build keeps two granules in flight, so its context
registers and row buffers are a quarter of the full-size ones, and its rate
is set by the latency over those two entries. Its H copy and normalized rows then come under 4,096 bits, which the
RAM wrappers would build from flops, so they are given a few more words and
map to register-file macros.

The sustained rate, measured by ``make test-dn_filt`` with the ring kept full,
is given below.

.. list-table::
   :header-rows: 1

   * - Build
     - Layers
     - Cycles per granule
   * - Full size
     - 1, 2, 3, 4, 6 and 8
     - 33.0
   * - Layout size
     - 1 and 2
     - 9.1
   * - Layout size
     - 3 and 4
     - 11.0
   * - 24 antennas, 6 layers
     - 1, 2, 3, 4 and 6
     - 25.0
   * - 16 antennas, 3 layers
     - 1, 2 and 3
     - 17.0
   * - Layout size, ``FILT_MACS = 1``
     - 1 and 2
     - 159.1
   * - Layout size, ``FILT_MACS = 1``
     - 3 and 4
     - 161.5
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - 1 and 2
     - 191.8
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - 3 and 4
     - 194.2
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - 6
     - 197.1

In wide builds such as ``NANT = 8`` with ``FILT_MACS = 16`` the front end sets the rate of 3-
and 4-layer granules, because its two sweeps over three blocks outlast the
eight antenna groups of pass one. In the narrow builds the latency over the
two granules in flight sets the rate, because the serial gain stage adds 22
cycles per layer to it. The H store is a ring of 96 granules on a one-read one-write RAM.

``dn_wbank`` holds two banks, each on one-port RAMs with a word of
``NLAYER x EQ_ANT_PER_CYCLE`` weights, and a flop bitmap of present granules
that is cleared in one cycle when the producer acquires the bank. Every RAM
request (enable, write enable, address and write data) is registered in front
of the RAMs, and the read data goes to ``dn_eq`` straight from the RAM through
the bank select, so the read latency stays two cycles. At full size a weight
RAM address reaches the 54 macros of a bank, and the register keeps the bank
select logic off that net. A write reaches its RAM one cycle after the producer
offers it, which is still before the bank can be read.

Data path
---------

``dn_rx`` tags each RE in a short pipeline that compares its PRB against all
16 allocations at once, then writes it into the symbol buffer, two interleaved
one-port RAM banks that take one write and one read per cycle. The head RE is
released when its bank is ready, or as late at its deadline.

Each RE carries its deadline as a 20-bit cycle stamp, which is compared with
the cycle counter modulo 2^20. Two more facts keep the late release exact for
any hold. The input side marks every RE of a symbol that began more than 2^16
cycles (the largest budget) before it, and the buffer counts the REs stored
before each of the last two age ticks, one tick every 2^16 cycles. A head RE
that is marked, or that is still counted at the older tick, has passed its
deadline, and for every other head RE the stamps are less than 2^19 cycles
apart, so the modular comparison is right.

The deadline signal to ``dn_hin`` has one entry per slot context. Two registers
hold the slot and deadline of the first waiting RE of each slot, written from
the second tagging stage, and each raises its entry once the cycle count plus
``INTAKE_LEAD`` reaches that deadline. The entry stays high until its slot is
neither context, so the stamp never wraps under it. ``dn_hin`` closes the
intake when either entry names its slot. While an intake is open its waiting
REs can leave only as late, so the first waiting RE stays the oldest one.

A sample ``tlast`` inside an RE stores the RE with zero data and
``TRUNCATED``, which sends it out like an RE with a differing source epoch.

``formal/dn_rxbuf`` checks the buffer at one PRB (12 REs) at one and two
beats per RE, with any slot tags, source epochs, bank states, aborts and
output stalls. 2-induction shows, with no bound on the run, that no RE is
lost, duplicated or reordered, and that the oldest RE, once past its deadline,
leaves after at most ``4 + BEATS`` cycles in which the output is ready. The
bound checker of ``dn_rx`` asserts the same properties in every simulation.

``dn_eq`` takes the RE beats through a two-entry register slice, so the bank
acquire decision starts from registers and its ready never reaches the symbol
buffer's read enable in the same cycle. Only the lanes of the build's
antennas pass the slice. It has ``NLAYER x EQ_ANT_PER_CYCLE``
complex multipliers, an adder tree per layer and an accumulator over the beats
of an RE, followed by the exponent shift, rounding and saturation. Each complex
multiplier forms three real products, ``c(a + b)``, ``b(c + d)`` and
``a(d - c)`` for weight ``a + jb`` and sample ``c + jd``, and the sample sums
are taken while the samples wait for their weights. With two or more antennas
per cycle, the first level of the adder tree sums the products of two antennas
in one add. The multipliers are most of the unit's area.

With one antenna per cycle and an even ``NLAYER``, the unit has half as many
multipliers and takes each antenna group in two steps, one for each half of
the layers. The weight word is read in both steps. An equalized RE then takes
``2 x NANT`` cycles and a zeroed RE ``NANT`` cycles, 16 and 8 at ``NANT = 8``
(``make test-dn_eq``). Because zeroed REs keep the rate of one antenna per
cycle, the abort still completes within the bound given in the Interface
specification, section Datapath abort.

The rounders are shared over as many passes as the cycles between two REs
allow. At full size the real parts of an RE are rounded in one cycle and the
imaginary parts in the next, and at one antenna per cycle with four layers a
single rounder takes the eight parts one after another. A build with one cycle
per RE has a rounder for every part. The output FIFO keeps the data and SINR
of ``NLAYER`` layers only.

``dn_eq`` acquires the bank of the head RE's slot and reads one antenna group
of weights per cycle, two cycles ahead of the samples. A bank is not released
while an RE of its slot is offered to the slice. It is released when an RE of
another known slot starts, or once it has expired and no RE is waiting. An RE
with an unknown slot tag does not release a bank, because the next symbol of
the bank's slot can still follow it.

``dn_out`` is a two-entry skid buffer with the counters and interrupt logic.

With the weights ready and the output ready, an RE leaves 24 cycles after its
last sample beat at full size (measured by ``make test-dn_rx``).

Control plane
-------------

``dn_cfg`` holds the shadow, active and previous tables in flops, because the
whole table is broadcast to the units. ``dn_seq`` validates a commit in a
fixed number of cycles, one allocation at a time against all others, and derives the granule
counts, list bases, padded sizes and block ends. Its estimate unit ``dn_seq_est`` then walks
the allocations once more, forms the inverter blocks and steps the cycle-estimate recurrence
in seven cycles per block, with a pointer that only moves forward over the blocks already
done for the ring limits. ``dn_slot`` applies a pending
commit in the boundary cycle and keeps the two slot contexts.

Datapath abort
--------------

An accepted ``ABORT`` write reaches every unit one cycle later as a single
start pulse from ``dn_slot``. ``dn_slot`` marks the current and previous slot
contexts as aborted and toggles a one-bit abort generation. The weight path is
cleared by holding ``dn_gram``, ``dn_inv`` and ``dn_filt`` in reset for that
cycle, while ``dn_hin`` empties its granule store and H store pointers and
``dn_wbank`` frees the producer bank and every ready bank, so both sides of
each link restart from empty together. ``dn_hin`` then drops every granule of
an aborted slot at its first beat.

In the data path, ``dn_rx`` stores the abort generation with every RE. An RE
whose generation is older than the current one, or that was tagged with an
aborted context, leaves the buffer at once as aborted. ``dn_eq`` counts the
REs it holds at the start pulse and zeroes them as they leave its output FIFO,
so only the two REs already in ``dn_out`` leave unchanged. Completion is
tracked in ``dn_out``: once ``dn_rx`` reports that no RE from before the abort
is left, the REs still in ``dn_eq`` and ``dn_out`` are counted down at the
output.

Memories
--------

Every array sits behind ``dn_ram_1p`` (one port) or ``dn_ram_1r1w`` (one read
and one write port). Both have a read latency of one cycle.

.. list-table::
   :header-rows: 1

   * - Memory
     - Full-size bits
     - Organization
   * - Sample buffer (``dn_rx``)
     - 3.4 M
     - One symbol of RE beats, FIFO
   * - Weight banks (``dn_wbank``)
     - 2 x 2.5 M
     - Per-granule weights, exponents, SINR, flags
   * - H store (``dn_filt``)
     - 0.8 M
     - Ring of 96 granules
   * - Inverter rings, feedback and operand delay lines (``dn_inv``)
     - about 0.7 M
     - 64-granule input and output rings, per-matrix banks for 32 granules,
       and one circular delay line per operand path that the step table uses
   * - Filter row buffers (``dn_filt``)
     - 344 k
     - ``G`` rows, a copy of the prepared H and the normalized rows for eight granules
   * - Granule store (``dn_hin``)
     - 16 k
     - Two granules
