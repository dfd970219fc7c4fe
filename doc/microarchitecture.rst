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
at full size, so an 8-layer granule takes 36 cycles and a 1- or 2-layer
granule 3 cycles. Products are exact, the sums use an adder tree, and the
normalization shift and rounding have their own stages. A granule's entries
are written row by row into the inverter's input ring of 64 granules.

``dn_inv`` forms blocks of up to 32 granules and runs each block through the
steps of its program. A step issues one granule every ``INV_II`` cycles and
takes ``n * INV_II + alpha`` cycles for ``n`` granules, where alpha is the
fixed depth of the unit chain. The step table, the interconnect and the
feedback banks serve the P = 2, 4 and 8 programs, and only P = 2 runs through
the filter in this release. A build carries only the programs its ``NLAYER``
can need. Each operand that a step takes from the rings, the feedback banks or
an earlier unit reaches its unit through a fixed-length circular delay line in
RAM, so only valid bits and the step number travel through flops. Inverses go
to an output ring of 64 granules.

Every 24-bit multiply in MUL2 and INV2 is split into two partial products
against the halves of its second factor, which are added in the next stage.
``INV_II`` narrows the units as well as the issue rate. At ``INV_II = k`` a
MUL2 forms its eight complex product terms over k cycles with 8 / k lanes, an
ADD2 aligns and adds its eight components over k cycles, and an INV2 spreads
its three determinant products over up to three cycles and its four adjugate
products over up to four. The results are gathered and normalized once all
phases are in. Each phase adds one cycle to its unit's latency. Alpha is the
two fetch cycles plus the latencies of the eight units in chain order, and
``alpha_of`` in ``dn_inv_pkg`` computes it for a given ``INV_II``.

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

Because granules enter the datapath at most once every ``INV_II`` cycles, a
delay line of ``d`` cycles keeps one word per ``INV_II`` cycles of delay
(``(d + 2 INV_II - 2) / INV_II`` words in integer division, rounded up to a
power of two). Each delay line keeps its own read and write address counters,
and the interconnect decodes every operand select, result select and write
enable from the step number one stage before it is used. No shared counter or
step register therefore drives a wide select or a delay-line address directly.

A new block starts as soon as the block before it has issued its last granule,
whatever the two programs are. When the next block is already formed and the
output ring has room for it, its first result write follows the last result
write of the block before it by at most ``INV_II + 1`` cycles (2 cycles at full
size and 9 at the layout size, checked on every block change by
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

At the layout size with ``FILT_MACS = 16`` the front end sets the rate of 3-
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

``dn_eq`` takes the RE beats through a two-entry register slice, so the bank
acquire decision starts from registers and its ready never reaches the symbol
buffer's read enable in the same cycle. It has ``NLAYER x EQ_ANT_PER_CYCLE``
complex multipliers, an adder tree per layer and an accumulator over the beats
of an RE, followed by the exponent shift, rounding and saturation. Each complex
multiplier forms three real products, ``c(a + b)``, ``b(c + d)`` and
``a(d - c)`` for weight ``a + jb`` and sample ``c + jd``, and the sample sums
are taken while the samples wait for their weights. With two or more antennas
per cycle, the first level of the adder tree sums the products of two antennas
in one add. The multipliers are most of the unit's area. The rounders take the real parts of an RE in one cycle and
the imaginary parts in the next, because an RE spans at least two cycles in
every build with ``NANT / EQ_ANT_PER_CYCLE`` of two or more. A build with one
cycle per RE has a rounder for every part. It acquires
the bank of the head RE's slot and reads one antenna group of weights per
cycle, two cycles ahead of the samples. A bank is not released while an RE of
its slot is offered to the slice.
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
