Microarchitecture
=================

The block has two halves that meet only in the weight banks. The weight path
turns one slot's channel estimates into per-granule unbiased MMSE weights and
SINR. The data path buffers antenna samples, equalizes each RE with the weights
of its own slot and sends the layer symbols to the demapper. A control plane
holds the registers, the slot timing and the commit of new configurations.

.. code-block:: text

   estimates --> dn_hin -----------> dn_wht --> dn_gram --> dn_inv --> dn_filt --> dn_wbank --> dn_eq --> dn_out --> symbols
                  |  |                ^  |                               ^  ^       (2 banks)     ^
                  |  +--> dn_cinv ----+  +------ whitened H -------------+  |                     |
                  |   (covariance store)  (inverse ring)                    |                     |
                  +----------------------- H store -------------------------+                     |
   samples  -------------------------------------------------------------------------> dn_rx -----+
   AXI4-Lite --> dn_cfg <--> dn_slot <-- strobe                                            irq <-- dn_out
                   |
                   +-------> dn_seq (validation, granule list, block plan)

Units are connected by SystemVerilog interfaces with modports
(``rtl/dn_*_if.sv``), and the top level ``dn_top`` has flat ports. You trade
area against throughput with ``EQ_ANT_PER_CYCLE``, ``GRAM_MACS``,
``FILT_MACS``, ``INV_II``, ``WHT_MACS`` and ``CINV_MACS``, which set the width
of ``dn_eq``, ``dn_gram``, ``dn_filt``, ``dn_inv``, ``dn_wht`` and the core of
``dn_cinv``.

An allocation in IRC mode takes two more units. ``dn_cinv`` inverts the loaded
covariance of each covariance group, and ``dn_wht`` whitens every channel
granule of the group with that inverse before the Gram unit reads it. MMSE
granules pass ``dn_wht`` unchanged, and ``dn_cinv`` sees nothing of an MMSE
slot. The Interface chapter (section Parameters) gives
their ranges and the values of the two build sizes.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Unit
     - Function
     - Sub-modules
   * - ``dn_cfg``
     - AXI4-Lite slave, identification registers (``ID``, ``PARAM``,
       ``VERSION``), shadow, active and previous slot configurations, commit
       lock and status
     - ``dn_cfg_axil``
   * - ``dn_slot``
     - Boundary detection, commit apply, epoch, current and previous slot
       contexts, abort start
     -
   * - ``dn_seq``
     - Commit validation in a fixed number of cycles, granule list, block plan
       and cycle estimate
     - ``dn_seq_est``
   * - ``dn_hin``
     - Estimate intake by slot, granule placement, masking, block exponent,
       granule store, covariance entry intake and the shift ``c``
     - ``dn_hin_gstore``, ``dn_hin_cov``
   * - ``dn_cinv``
     - Covariance store and headers, dispatch in list order, inverse ring
       producer, and the core that forms ``Q = Rl^-1`` of a group
     - ``dn_cinv_core``
   * - ``dn_wht``
     - Inverse ring, column fetch, MAC array, normalization and output
       buffers, MMSE pass-through, ring release, whitened H store writes
     - ``dn_wht_ring``, ``dn_wht_mac``, ``dn_wht_out``
   * - ``dn_gram``
     - Upper triangle of ``A = H^H H + sigma^2 I``, or ``H^H B + I`` for an
       IRC granule, normalization, padding and the entry FIFO
     - ``dn_gram_norm``
   * - ``dn_inv``
     - Block former and step sequencer, input and output rings, two INV2,
       four MUL2 and two ADD2 units with their interconnect, feedback banks
     - ``dn_inv_seq``, ``dn_inv_aring``, ``dn_inv_oring``, ``dn_inv_fbank``,
       ``dn_inv_xbar``
   * - ``dn_filt``
     - ``G = A^-1 H^H``, gain, SINR, unbiased weights, H store, bank producer
     - ``dn_filt_hstore``, ``dn_filt_load``, ``dn_filt_pass1``,
       ``dn_filt_pass2``, ``dn_filt_comp``, ``dn_filt_gain``,
       ``dn_filt_pass3``
   * - ``dn_wbank``
     - Two weight banks with the exclusive acquire and release handshake and
       expiry
     -
   * - ``dn_rx``
     - Sample intake, RE tagging, one-symbol buffer, late release, deadline
       signal to ``dn_hin``
     -
   * - ``dn_eq``
     - Input register slice, bank consumer, multiply-accumulate lanes,
       exponent and output scale, output FIFO
     - ``dn_skid``, ``dn_eq_mac``, ``dn_eq_round``
   * - ``dn_out``
     - Output skid buffer, counters and interrupt
     -

The units contain the sub-modules below. Where a module exists only in some
builds, the build parameters select it at elaboration.

.. list-table::
   :header-rows: 1
   :widths: 20 20 40 20

   * - Module
     - Instantiated in
     - Function
     - Builds
   * - ``dn_cfg_axil``
     - ``dn_cfg``
     - AXI4-Lite slave of the register port
     - All
   * - ``dn_seq_est``
     - ``dn_seq``
     - Cycle estimate of a validated table
     - All
   * - ``dn_hin_gstore``
     - ``dn_hin``
     - Two-granule store in flops, read by ``dn_gram`` through ``dn_wht``
     - All
   * - ``dn_hin_cov``
     - ``dn_hin``
     - Covariance store slots in list order, missing runs, raw beat writes,
       the largest loaded diagonal and the shift ``c``, pushes to ``dn_cinv``
     - All
   * - ``dn_cinv_core``
     - ``dn_cinv``
     - Contexts of the groups in flight, sweep requests, pivot and
       reciprocal square root, working arrays of ``L`` and ``Vm``, shift of
       ``Q``
     - All
   * - ``dn_cinv_xbuf``
     - ``dn_cinv_core``
     - Column reads of a group from the covariance store and the working
       matrix columns of each context
     - All
   * - ``dn_cinv_xcol``
     - ``dn_cinv_xbuf``
     - A raw row of ``M`` into a working matrix column, with the group shift,
       antenna scales, mask and load
     - All
   * - ``dn_cinv_issue``
     - ``dn_cinv_core``
     - One sweep at a time for the oldest context that asks
     - All
   * - ``dn_cinv_mac``
     - ``dn_cinv_core``
     - ``NANT`` lanes of ``cinv_terms`` complex multipliers each, with the
       accumulator bank of each context
     - All
   * - ``dn_cinv_post``
     - ``dn_cinv_core``
     - Lane scaling of a Cholesky column, a triangular inverse row or a
       column of ``Q``, rounding, clamp and the scale product
     - All
   * - ``dn_rsqrt``
     - ``dn_cinv_core``
     - Pipelined Newton-Raphson reciprocal square root, two iterations, 8
       stages
     - All
   * - ``dn_rsqrt_seed``
     - ``dn_rsqrt``
     - Reciprocal square root seed table, generated by
       ``rtl/gen_rsqrt_seed.py``
     - All
   * - ``dn_wht_ring``
     - ``dn_wht``
     - Inverse ring of ``QRING_DEPTH`` groups, skewed over ``NANT`` banks
     - All
   * - ``dn_wht_mac``
     - ``dn_wht``
     - ``WHT_MACS`` complex multipliers, adder tree and row accumulators
     - All
   * - ``dn_wht_out``
     - ``dn_wht``
     - Entry RAMs, block normalization to 16 bits, two output buffers read
       by ``dn_gram`` and written to the H store
     - All
   * - ``dn_gram_norm``
     - ``dn_gram``
     - Rounding and saturation of the normalized real, imaginary and noise
       terms
     - All
   * - ``dn_inv_seq``
     - ``dn_inv``
     - Block former, block descriptor queue and step issue
     - All
   * - ``dn_inv_aring``, ``dn_inv_oring``
     - ``dn_inv``
     - Input ring of Gram entries and output ring of inverses, 64 granules
       each
     - All
   * - ``dn_inv_fbank``
     - ``dn_inv``
     - Feedback banks of the intermediate matrices
     - ``NLAYER`` above 4
   * - ``dn_inv_xbar``
     - ``dn_inv``
     - Step interconnect with the eight datapath units and their delay lines
     - All
   * - ``dn_inv_dline``
     - ``dn_inv_xbar``
     - Fixed-length delay line of one operand or result
     - All
   * - ``dn_inv2``, ``dn_mul2``, ``dn_add2``
     - ``dn_inv_xbar``
     - 2x2 inverse with determinant floor, 2x2 product and 2x2 sum, each in
       the form that ``INV_II`` selects
     - All
   * - ``dn_inv_bnorm``
     - ``dn_inv2``, ``dn_mul2``, ``dn_add2``
     - Block normalization to 24-bit mantissas once every phase of a granule
       is in
     - ``INV_II`` below 64
   * - ``dn_recip``
     - ``dn_inv2``, ``dn_filt_gain``
     - Pipelined Newton-Raphson reciprocal, two iterations
     - ``dn_inv2`` at ``INV_II`` below 64, ``dn_filt_gain`` in a wide filter
   * - ``dn_inv2_serial``, ``dn_mul2_serial``, ``dn_add2_serial``
     - ``dn_inv2``, ``dn_mul2``, ``dn_add2``
     - Single-lane unit that holds the operands of one granule
     - ``INV_II`` = 64
   * - ``dn_inv_snorm``
     - The three serial units
     - Normalization and clamp of one component per cycle
     - ``INV_II`` = 64
   * - ``dn_recip_seed``
     - ``dn_recip``, ``dn_recip_serial``, ``dn_inv2_serial``
     - Reciprocal seed table of 64 entries, generated by
       ``rtl/gen_recip_seed.py``
     - All
   * - ``dn_filt_hstore``
     - ``dn_filt``
     - H store RAM, its ingress and whitened write ports and the complete slots
     - All
   * - ``dn_filt_load``
     - ``dn_filt``
     - Front end that reads the inverse from the output ring and assembles it
     - All
   * - ``dn_filt_pass1``
     - ``dn_filt``
     - ``G = A^-1 H^H`` and the row shifts, with the H copy and ``G`` row
       buffers
     - All
   * - ``dn_filt_row``
     - ``dn_filt_pass1``
     - Whole rows of ``G`` for one antenna group per cycle
     - ``FILT_MACS`` of at least ``NLAYER^2`` (wide)
   * - ``dn_filt_mac``
     - ``dn_filt_pass1``
     - ``R`` rows of ``T`` terms per cycle, accumulated over the term cycles
     - ``FILT_MACS`` below ``NLAYER^2`` (narrow)
   * - ``dn_filt_pass2``
     - ``dn_filt``
     - Normalized rows and ``beta = diag(G H)``
     - All
   * - ``dn_filt_comp``
     - ``dn_filt``
     - IRC gain numerator from the complement, one layer per cycle
     - All
   * - ``dn_filt_gain``
     - ``dn_filt``
     - Gain and complement reciprocals and the SINR
     - All
   * - ``dn_recip_serial``
     - ``dn_filt_gain``
     - Newton-Raphson reciprocal and a second product on one multiplier
     - Narrow filter
   * - ``dn_filt_pass3``
     - ``dn_filt``
     - Unbiased 18-bit weights and the meta word of a granule into the bank
     - All
   * - ``dn_filt_round``
     - ``dn_filt_pass2``, ``dn_filt_pass3``
     - Rounding and saturation of the row results
     - All
   * - ``dn_skid``
     - ``dn_eq``
     - Two-entry register slice of the RE beats
     - All
   * - ``dn_eq_mac``
     - ``dn_eq``
     - Multiply-accumulate lane of one layer, or of two layers in turn
     - All
   * - ``dn_eq_tree``
     - ``dn_eq_mac``
     - Antenna adder tree of a lane
     - All
   * - ``dn_eq_round``
     - ``dn_eq``
     - Exponent shift, rounding and saturation to 16 bits
     - All
   * - ``dn_ram_1p``, ``dn_ram_1r1w``
     - Several units
     - RAM wrappers (see Memories)
     - All

Pipelines
---------

Every latency of the block is fixed by a constant or function of the RTL.
The weight-path timing constants of ``dn_pkg`` (``HIN_OPEN_CYCLES`` to
``WBANK_READY_CYCLES``), the filter functions and the inverter step latency
alpha are given with their values in the Arithmetic chapter (section Cycle
estimate), where the bound checker that times each of them is named. If you
change the pipeline of a unit, you must change its constant as well, or the
unit fails its own tests.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Pipeline
     - Latency
     - Defined by
   * - ``dn_hin``, last estimate beat to the offer to ``dn_gram``
     - ``HIN_READ_DELAY``
     - ``dn_pkg``
   * - ``dn_hin_cov``, last beat of a covariance entry to its push
     - 4 cycles
     - ``done_pipe`` of ``dn_hin_cov``
   * - ``dn_cinv_core``, start of a group that finds the core idle to its
       last ``Q`` column
     - ``cinv_latency``
     - ``dn_pkg``
   * - ``dn_cinv_core``, starts of back-to-back groups
     - ``cinv_interval``, an estimate and not a bound
     - ``dn_pkg``
   * - ``dn_rsqrt``
     - 8 cycles, a normalization and seed stage and three products for each
       iteration
     - ``STAGES`` of ``dn_rsqrt``
   * - ``dn_wht``, IRC granule offered to an idle unit to its offer to
       ``dn_gram``
     - ``wht_latency``
     - ``dn_pkg``
   * - ``dn_wht``, MAC passes of back-to-back IRC granules
     - ``wht_interval``
     - ``dn_pkg``
   * - ``dn_gram``, last column read to the input ring commit
     - ``Kg(P)``
     - ``gram_latency`` of ``dn_pkg``
   * - ``dn_inv``, block close to its first step
     - ``INV_OPEN_CYCLES``
     - ``dn_pkg``
   * - ``dn_inv``, issue to the operands of the first unit
     - 2 cycles, a ring or bank read and the operand select
     - ``FETCH_LAT`` of ``dn_inv_pkg``
   * - ``dn_inv``, one datapath unit
     - Table below
     - ``inv2_lat``, ``mul2_lat`` and ``add2_lat`` of ``dn_inv_pkg``
   * - ``dn_inv``, issue of a granule to the result write of its step
     - alpha, the fetch and the eight units in chain order
     - ``alpha_of`` of ``dn_inv_pkg``
   * - ``dn_inv`` to ``dn_filt``, result to filter start
     - ``IRING_HANDOFF``
     - ``dn_pkg``
   * - ``dn_filt`` front end
     - ``Ld(L)``
     - ``filt_load_cycles`` of ``dn_pkg``
   * - ``dn_filt``, granule start to its last bank write
     - ``Lf(L)``
     - ``filt_latency`` of ``dn_pkg``
   * - ``dn_recip``
     - 5 cycles, a seed stage and two stages for each iteration
     - ``STAGES`` of ``dn_recip``
   * - ``dn_filt`` to ``dn_wbank``, last write to bank ready
     - ``WBANK_READY_CYCLES``
     - ``dn_pkg``
   * - ``dn_wbank``, weight read address to data
     - 2 cycles
     - ``RD_LAT`` of ``dn_bank_if``
   * - ``dn_inv_oring``, inverse read address to data
     - 1 cycle
     - ``RD_LAT`` of ``dn_iring_if``
   * - ``dn_eq``, group issue to its accumulation
     - ``RD_LAT + 2 + log2(EQ_ANT_PER_CYCLE)``, 8 cycles at full size and 4
       at layout size
     - ``ACC_STAGE`` of ``dn_eq``
   * - ``dn_eq``, end of an RE's accumulation to its rounded result
     - 4 cycles, or the rounding passes plus 2 above two passes (10 at layout
       size)
     - ``ROUND_LAT`` of ``dn_eq``
   * - ``dn_rx`` to ``dn_out``, last sample beat of an RE to its output
     - The RE latency of the Interface chapter (section Data path)
     - Measured by ``make test-dn_rx``
   * - ``dn_seq`` validation
     - ``V`` of the Interface chapter (section Configuration and commit)
     - ``VAL_CYCLES`` of ``dn_pkg``

Weight path
-----------

Estimate intake
~~~~~~~~~~~~~~~

``dn_hin`` takes one estimate beat per cycle, so a full-size granule (32
antennas by 8 layers) arrives in 16 cycles. It checks the granule's slot,
epoch and list position on the first beat, writes the masked beats into the H
store of ``dn_filt`` as they arrive, and keeps two granules in flops
(``dn_hin_gstore``). The block exponent is found while the granule arrives,
and ``dn_gram`` reads normalized columns from the store.

In IRC mode the intake also takes covariance entries. ``tuser[25]`` marks an
entry only for an allocation whose ``IRC`` bit is set in the table of the
entry's slot, so a source that drives the bit on an MMSE allocation still
sends channel granules. Every covariance group of a slot is placed at the head
of the granule list, ahead of the first channel granule, at list position
``cov_base + group`` of its allocation. The checks of slot, epoch, list
position and framing are those of a granule, and a granule or close that
passes a group leaves it missing.

``dn_hin_cov`` gives each accepted entry a covariance store slot in list
order and writes its raw beats into the store of ``dn_cinv`` one cycle after
each is taken. Nothing is normalized in the intake. It takes the antenna
exponents from the header beat, rates each unmasked diagonal entry as it
passes (``2 d[i]`` plus the bit length of its real part), and keeps the
largest in a tree of pairs. The shift ``c`` then follows from that maximum and
the bit length of ``NOISE_VAR``, and the entry header is pushed to ``dn_cinv``
with ``c`` four cycles after the last beat. A dropped entry gives its store
slot back at once. A run of missing groups takes one store slot, because
``dn_cinv`` keeps list order. An entry that skips groups takes the slots of
its missing run and of itself together. A run left by a channel granule waits
in a queue of four runs until it can take a slot. An entry needs a free store
slot and an empty run queue to be accepted, and a granule that leaves a run
needs room in the queue, otherwise the beat waits at ``s_axis_est_tready``.
Only such a granule queues a run, so the queue never overflows.

Groups still open at an intake close are counted missing but are not pushed.
Every group of a slot is listed ahead of its granules, so open groups at a
close mean that the intake accepted no granule, and no granule can use them.
A close therefore needs no store slot and never waits, however fast the
boundaries come.

The intake close carries these fields to ``dn_wht``, ``dn_inv`` and
``dn_filt``, all set in the cycle after the close.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``slot``, ``epoch``
     - Slot number and epoch of the closed intake
   * - ``count``
     - Channel granules accepted for the slot
   * - ``cov``
     - Covariance groups pushed to ``dn_cinv`` for the slot, present or
       missing. This is the group count below the list pointer at the close,
       and ``dn_cinv`` commits exactly one inverse ring entry for each.

Covariance inverter
~~~~~~~~~~~~~~~~~~~

``dn_cinv`` holds the covariance store, a ring of
``cov_groups_max(NRB_MAX)`` slots of ``cov_beats(NANT)`` beats each, which is
enough for every group of one slot. A group is therefore read while later
groups of the slot are still written. The headers are kept in a RAM of their
own and read at the head of the list, one cycle after the head moves.

The head is dispatched in list order. A present group starts the core when
the core can take a start and the inverse ring has room. A missing run takes
one ring entry per cycle for each of its groups and never reaches the core.
Ring entries are allocated at dispatch and committed in the same order, each
once its last column is written or at once for a missing group. A commit uses
a cycle without a column write, because both use the ring slot index. A store
slot is freed once the core has read it, or at dispatch for a missing group,
and slots are given back to ``dn_hin`` in order.

The core (``dn_cinv_core``) carries each group in a context of its own, four
contexts where a lane takes two or more terms a cycle and two otherwise
(``cinv_contexts``). The column buffer (``dn_cinv_xbuf``) reads every column
of a group from the store ahead of its sweeps, one group at a time, the first
column together with the header beat. ``dn_cinv_xcol`` turns each raw row of
``M`` into a column of the 24-bit working matrix ``X`` with the group shift,
the antenna exponents, the mask and, on the diagonal, the load ``NOISE_VAR``,
and the column is stored in the region of the group's context. A context then
runs the Cholesky columns, the rows of the triangular inverse, the diagonal of
``Q`` and the columns of ``Q`` as sweeps. ``dn_cinv_issue`` issues one sweep
at a time, for the oldest context that asks, onto ``NANT`` lanes of
``cinv_terms`` complex multipliers each (``dn_cinv_mac``). Each context has
its own accumulator bank and its own region of the ``L`` and ``Vm`` arrays.
The pivot of a Cholesky column is raised to the floor and sent through
``dn_rsqrt``, and ``dn_cinv_post`` scales the lanes of each sweep with the
result. While one context waits for its pivot chain, the sweeps of another
fill the multipliers. ``Q`` columns leave in start order, so only the oldest
context sweeps them, and each column is written into the inverse ring with
``NANT`` entries of 48 bits. The shift of ``Q`` follows from the OR of the
diagonal entries, and the near-singular flag from the floored pivots and the
clamps of ``Sr`` and ``Vm``. Both go into the ring header with ``qexp``.

Whitening
~~~~~~~~~

``dn_wht`` sits between the granule store of ``dn_hin`` and ``dn_gram``.
While it holds no IRC granule it passes MMSE granules straight through, so an
MMSE slot sees no change. An MMSE granule behind an IRC granule waits until
the IRC granule has left the unit, which keeps the list order.

The inverse ring (``dn_wht_ring``) holds ``QRING_DEPTH`` (4) groups. Entry
``(i, j)`` of ``Qm`` is written to bank ``(i + j) mod NANT`` at column address
``j``, so that a row and a column of the full matrix ``Qf`` each read one entry
from every bank. A commit is registered together with the last column write,
so it never overtakes the column.

For the IRC granule at the head of the granule store, the unit looks up the
committed entry of its group among the entries of order 0 (see below) by group
position, and fetches the granule's columns into a staging buffer, two a
cycle. The staged header takes ``COV_MISSING``, the singular flag and ``qexp``
from the ring entry. The MAC
array (``dn_wht_mac``) has ``WHT_MACS`` complex multipliers, which take
``wht_terms`` antennas (the greatest common divisor of ``NANT`` and
``WHT_MACS``) of one row of ``Qf`` against as many layers as the multipliers
allow, followed by an adder tree of four terms a stage and an accumulator over
the antenna chunks of a row. Each row of ``Qf`` is read once from the ring,
and the entries that come from the mirrored half of ``Qm`` are conjugated on
the way in. A pass takes ``NANT^2 NLAYER / WHT_MACS`` cycles, 32 at full size. The next granule is
loaded into the array in the cycle of the last row's operand select, and the
finished one moves to an output buffer in the same cycle.

``dn_wht_out`` writes the whitened rows into two entry RAMs of even and odd
words, one half of each per granule, and normalizes two words a cycle. It
finds the shift ``sb`` that brings the largest component to 16 bits, rounds,
shifts and saturates, and forms the exponent ``w = 2 s - sb - qexp``, or
``w = 0`` for a missing group. Each of the two output buffers is read by
``dn_gram`` as a granule of the store (``Hn`` and ``Bm`` in the two column
reads) and written beat by beat to the H store through its whitened port, into
the slot that the granule took in ring order. A buffer is free once both have
taken it.

Ring entries are tied to intake closes by order, and no slot number takes
part in a match or a release. A close waits in a queue of ``CLOSE_DEPTH`` (4)
while ``dn_wht`` has not taken as many granules of its intake as the close
counts. A close whose granules have all been taken when it arrives, an empty
close included, is not queued. A queued close has an accepted granule that has
not been taken, and the granule store of ``dn_hin`` holds at most two of those,
so at most two closes wait, however close the boundaries come.

Each entry carries an order. Order 0 is the close at the head of the queue, or
the open intake while the queue is empty, order ``k`` is the ``k``-th queued
close after the head, and the open intake follows the queued closes. An entry
whose close has drained is dead. Every order drops by one when the head close
drains, and when a close arrives that is not queued, the entries of the open
intake become dead.

Commits reach the ring in intake order, so each one is given to the oldest
close that still has commits due. The close interface gives the number of
commits of each intake (``cov``). The unit counts the commits still due of
every queued close, and those still due of drained closes, which are dead when
they arrive. An empty close that arrives behind a queued close adds its due
commits to a dead count kept after that close. Commits made while an intake is
open are counted, and its close takes them over.

The oldest ring entry is released once no granule can still need it. It must
not be held by the staged or the running granule, and one of these must hold:

* The entry is dead.
* The entry has order 0 and an IRC granule of order 0 with a later group
  position has been taken from the store.
* The entry has order 0 and an IRC granule with a later group position waits
  at the head of the store.

MMSE granules take no part in a release, because an MMSE allocation can lie
between two IRC allocations in list order. The close frees the entry of a
group that ended in mid-group, and a later granule frees that of a group whose
last granule was dropped.

Gram matrix
~~~~~~~~~~~

``dn_gram`` has ``GRAM_MACS`` complex multipliers and spends
``NANT / GRAM_MACS`` cycles on each entry of the upper triangle. At full size
that is one entry per cycle, so an 8-layer granule takes 36 cycles and a 1- or
2-layer granule 3 cycles. The measured rates are in the README, section
Measured results. Products are exact, the sums use an adder tree, and the
normalization shift and rounding have their own stages. The entries wait in a
FIFO of three granules and eight more entries. A build whose FIFO would be
kept in flops (see Memories) gets 64 entries instead, so that the FIFO maps to
register-file macros. A granule's entries are written row by row into the
inverter's input ring.

For an IRC granule the two column reads return ``Hn`` and the whitened ``Bm``,
which ``dn_wht`` serves, and the same multipliers form ``conj(Hn) Bm``. The
diagonal's imaginary part is cleared on its way to the ring, and the noise
term is the identity ``one_n``. Because an IRC diagonal can be as small as
``one_n`` alone, the normalization also shifts left, by up to 22 bits, and
the shift follows the larger of the largest and the negated smallest
diagonal. MMSE granules take the same path with the same timing.

Inverter
~~~~~~~~

``dn_inv`` forms blocks of up to 32 granules of one slot and one padded size,
and runs each block through the steps of its program. A step issues one
granule every ``INV_II`` cycles and takes ``n * INV_II + alpha`` cycles for
``n`` granules, where alpha is the fixed depth of the unit chain. The step
table, the interconnect and the feedback banks serve the P = 2, 4 and 8
programs. A build keeps only the paths of the programs its ``NLAYER`` can
need, and the feedback banks exist only in builds of more than four layers.
Inverses go to an output ring of 64 granules.

A block ends at a change of padded size, at 32 granules, at a granule with
``block_last``, or at the last granule that the intake close of its slot
counts. The inverter tells the slots apart by order and count alone, because
slot numbers can skip and come round after three boundaries. Every close of an
earlier intake reaches ``dn_inv`` before any granule of a later intake is
committed, so a commit belongs to the oldest close whose count is not yet
reached, or with no such close to the intake that is still open. The closes
whose granules are not all in the ring wait in a queue, oldest first, and only
the oldest is compared with the commits. Its count starts at the first commit
after the close before it is met. A close that comes after the last commit of
its intake ends the open block in its own cycle, and a close with no granules
takes no entry.

Every queued close waits for at least one granule that it counts and that has
not reached the ring. The table below lists where such a granule can be, and
its figures do not depend on the build size. The queue holds 16 closes, one
more than can wait, and the inverter checker stops the run if a close would
be pushed into a full queue.

.. list-table::
   :header-rows: 1

   * - Place
     - Granules
   * - Granule store of ``dn_hin``, with its stage register
     - 2
   * - ``dn_wht`` staging buffer and MAC pass
     - 2
   * - ``dn_wht`` output buffers
     - 2
   * - ``dn_gram`` records
     - 8
   * - ``dn_gram`` ring write register
     - 1
   * - Total
     - 15

The input ring keeps one row per granule slot. The inverter gathers the
entries of a granule in a staging register as ``dn_gram`` writes them, one
granule at a time, and writes the whole row, with the determinant floor, in
the cycle after the commit. The row is read in one cycle at issue, and its
slot is released in the cycle after the result of the granule's last step, so
the slots of a block come free during its last step rather than when the next
block starts. Both rings stay 64 granules deep at every size, because
``dn_gram`` and ``dn_seq`` count the input ring at that depth and the output
ring is then never the tighter of the two. Both rings are read in every
cycle. The fetch and the filter take the read data only in the cycle after the
read.

Every 24-bit multiply in MUL2 and INV2 is split into two partial products
against the halves of its second factor, which are added in the next stage.
``INV_II`` narrows the units as well as the issue rate. At ``INV_II = k`` up to
8, a MUL2 forms its eight complex product terms over k cycles with 8 / k lanes,
an ADD2 aligns and adds its eight components over k cycles, and an INV2
spreads its three determinant products over up to three cycles and its four
adjugate products over up to four. The results are gathered and normalized
(``dn_inv_bnorm``) once all phases are in. Each phase adds one cycle to its
unit's latency.

At ``INV_II = 64`` (``SERIAL_II`` in ``dn_inv_pkg``) each unit holds the
operands of a granule and runs them through a single lane
(``dn_mul2_serial``, ``dn_add2_serial`` and ``dn_inv2_serial``). A MUL2 forms
the 64 partial products of a granule on one 25 x 13 bit multiplier and adds
the eight of each component into its sum. An ADD2 aligns, rounds and adds one
operand component per cycle, 24 in all. An INV2 uses one 26 x 14 bit
multiplier, two cycles per product, in turn for the three determinant
products, the four products of the two Newton-Raphson iterations and the four
adjugate products. In all three the components are then normalized and
clamped one per cycle (``dn_inv_snorm``). A unit in this form takes a new
granule at most once every 64 cycles.

The unit latencies are given below. ``make test-dn_inv``
(``dn_inv/tb_dn_inv_units``) checks every result of each unit at its latency.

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

Each operand that a step takes from the rings, the feedback banks or an
earlier unit reaches its unit through a fixed-length delay line
(``dn_inv_dline``), and so does every result that waits for the write at
alpha. Because granules enter the datapath at most once every ``INV_II``
cycles, a line of ``d`` cycles keeps one word per ``INV_II`` cycles of delay.
A line of at most ``INV_II`` cycles is a single register that loads on its
write enable. A longer line is a circular RAM of
``(d + 2 INV_II - 2) / INV_II`` words in integer division, rounded up to a
power of two and at least two, with its own read and write address counters.
A RAM line wider than 128 bits that would be kept in flops (see Memories) gets
32 words, so that it maps to register-file macros.

Only valid bits, step numbers and ring slots travel through flops beside the
datapath. They move once per window of ``INV_II`` cycles, each with the phase
of its issue in the window, because issues are at least ``INV_II`` cycles
apart and a window holds at most one. A stage of the datapath finds its
granule by window and phase, so the control of a datapath of alpha cycles
takes about alpha / ``INV_II`` words of flops. The interconnect decodes every
operand select, result select and write enable from the step number one
stage before it is used. No shared counter or step register therefore drives a
wide select or a delay-line address directly.

A new block starts as soon as the block before it has issued its last granule,
whatever the two programs are. When the next block is already formed and the
output ring has room for it, its first result write follows the last result
write of the block before it by at most ``INV_II + 1`` cycles.
``make test-dn_inv`` checks this bound on every block change
(``dn_inv/tb_dn_inv_psize``, ``tb_dn_inv_psize8`` and ``tb_dn_inv_psize64``).

Filter
~~~~~~

``dn_filt`` keeps up to eight granules in flight, each in one entry of its
context registers and row buffers. A build whose pass one takes fewer than
eight cycles per granule keeps sixteen, and a narrow build (below) keeps two.
The context registers and the two copies of the assembled inverse are flops,
because each pass reads all ``NLAYER`` values of one entry in a cycle while
other stages read other entries.

The front end (``dn_filt_load``) reads the used upper blocks of the inverse
from the output ring, one block per cycle, in two sweeps. The first sweep
finds the row exponent of each block row. The second aligns each block to the
row exponent of its own rows and, conjugated, to that of its mirror rows, so
the P x P inverse is assembled in flops. A single block (P = 2) is read once.
The front end loads the next granule while pass one runs the previous one.

Pass one (``dn_filt_pass1``) forms ``G = A^-1 H^H`` and the row shifts, pass
two (``dn_filt_pass2``) the normalized rows and ``beta = diag(G H)``, the gain
stage (``dn_filt_gain``) both reciprocals and the SINR, and pass three
(``dn_filt_pass3``) writes the unbiased 18-bit weights and then the granule's
meta word into the bank. In a wide build each pass takes one antenna group per
cycle, which is one antenna at full size, and the gain stage takes one layer
per cycle on two pipelined reciprocals (``dn_recip``). When the entries of a
group do not divide the 16-entry estimate beat (``NLAYER`` = 6), a group can
run over a beat boundary. Pass one then reads the beat that holds the group's
last entry and takes its first entries from the beat read in the cycle before,
so the rate stays at one group per cycle.

A build with fewer filter MACs than ``NLAYER^2`` is narrow, and its passes
take one antenna over several cycles. Each pass one cycle forms ``R`` rows of
``G`` over ``T`` of the ``NLAYER`` terms (``dn_filt_mac``), where ``R * T`` is
at most ``FILT_MACS`` and both divide ``NLAYER``, and a block of rows is
accumulated over its ``NLAYER / T`` term cycles. With ``FILT_MACS = 1`` at
four layers this is one complex product per cycle and 16 cycles per antenna.
Passes two and three take one block of ``R`` rows per cycle. The gain stage
has no reciprocal pipeline. A serial unit (``dn_recip_serial``) runs the
Newton-Raphson steps of ``dn_recip`` on one 26 x 13 bit multiplier, low half
then high half, and then forms the product of the result with a second
operand on the same multiplier, which gives the exact results of the wide
stage. Each layer takes two runs, the gain reciprocal with the weight
magnitude and then the complement reciprocal with the SINR product, so layers
are issued ``FILT_GAIN_GAP`` cycles apart. The two granules in flight make the
context registers and row buffers a quarter of the full-size ones. The H copy
and normalized rows would then be kept in flops (see Memories), so
``filt_buffer_depth`` gives them a few more words and they map to
register-file macros.

For an IRC granule pass one reads ``Bm`` from the H store with no shift, and
pass two's gain sum is not used. ``dn_filt_comp`` forms the gain numerator
``Bi`` of each layer from ``sigma_m`` and the inverse diagonal as soon as pass
one has taken the inverse, with its own multiplier, and writes it in place of
the gain sum, so the gain stage runs exactly as for MMSE. It issues one layer
per cycle and holds one granule, because two inverse loads are at least six
cycles apart, and at least nine in the 7- and 8-layer builds. The checker
asserts that every start finds the unit free and that ``Bi`` is ready before
the gain stage takes the granule.

The IRC flags reach pass three in the granule header through the inverter
rings. The meta word of a granule of a missing group carries ``COV_MISSING``
alone, with SINR 0 on every layer, so ``dn_eq`` zeroes its REs. A granule of a
group flagged singular by ``dn_cinv`` carries ``NEAR_SINGULAR``, as one flagged
by its own inversion or gain does.

The filter keeps the intake closes in a queue of two. It takes the weight
bank for the close at the queue head, or with the queue empty for the slot of
the granule at the ring head, and releases it once the close count is written.
Granules leave the output ring in slot order and closes arrive in boundary
order, so the filter tells which slot a granule belongs to from the close
counts and not from its slot number, which can come round again after three
boundaries. When the bank of a slot is lost, its close is popped as soon as it
reaches the queue head, and the granules that the close still counts are
dropped as they reach the ring head. Later slots can take their banks
meanwhile. A granule is dropped only while the lost slot's close count is
not reached. If every granule of the slot started before the loss, the ring
head already belongs to the next slot and is kept for its bank. Until the
close of the lost slot arrives, the ring head is neither dropped nor started,
because its count is not yet known.

The head close asks for its bank in every cycle until it is granted or
popped, and its release does not wait for the front end to empty. Each
granule in flight carries its own write enable, which a bank loss clears, so
the granules of a lost slot can drain through the passes while the next slot
holds its bank and they write nothing into it. ``dn_hin`` sends the close of
slot ``s`` 3 cycles after the boundary of ``s`` at the earliest, and by then
every close whose slot that boundary expires has left the queue or leaves in
that cycle. At most one older close is queued when a close arrives, whatever
the spacing of the boundaries, and the checker asserts that the queue has room
for every close (``a_close_room``).

A slot number moves by up to 127 at one boundary, so the age of a slot modulo
256 tells whether its bank has expired only at the first boundary that
expires it. The filter therefore reads the slot context of ``dn_cfg_if`` and
keeps an expired flag with every queued close. The flag is set when the close
arrives if the current slot minus the slot of the close, modulo 256, is 2 or
more, and at every later boundary by the same test. The test on arrival is
sound because ``dn_hin`` closes a slot at the latest in the boundary cycle
that expires it, so at most one more boundary can pass before the close
arrives. An expired close at the queue head asks for no bank and is popped
at once, and the granules it counts are dropped as those of a lost slot are.
A head that holds its bank loses it in the boundary cycle and is popped in
the next. With the queue empty, the acquire for the ring head is made before
the close of its slot arrives, so the same bound holds and the test of
``dn_wbank`` refuses it if the slot has expired. The checker keeps its own
copy of the queue flags and asserts that no acquire is made for an expired
close (``a_acq_not_expired``).

The table lists the benches of the close handling.

.. list-table::
   :header-rows: 1

   * - Bench
     - Stimulus
   * - ``dn_filt/tb_filt_closes``
     - 40 boundaries 2 to 20 cycles apart, with slot steps of 1, of 85 and
       86, and of 127, behind an IRC granule of the lost slot that waits in
       the front end for its H
   * - ``dn_filt/tb_filt_walk``
     - One granule a slot at the layout size, with boundaries 2 to 20 cycles
       apart
   * - ``dn_filt/tb_filt_wrap``
     - Boundaries in three consecutive cycles with slot steps of 127, 127
       and 2, so that the slot number of an expired empty close has come
       round when it heads the queue. The close arrives among the boundaries
       in one case, and in the other it waits behind an older close that
       holds its bank and loses it at the first of them.
   * - ``dn_filt/tb_filt_lost``
     - A slot of two granules, and one of one granule, loses its bank at the
       layout size after all its granules have left pass one and before the
       last is written, while the granule of the next slot waits at the ring
       head

``make test-dn_filt`` measures the sustained rate with the ring kept full. It
checks that the rate is within ``filt_cycles`` of ``dn_pkg`` and that the
latency of the first granule equals ``filt_latency``. The rates of the full
and the layout size are in the README, section Measured results, and the
table gives those of the other builds of the bench.

.. list-table::
   :header-rows: 1

   * - Build
     - Bench
     - Layers
     - Cycles per granule
   * - 8 antennas, 2 layers, ``FILT_MACS = 16``
     - ``dn_filt/tb_filt``
     - 1 and 2
     - 6.0
   * - 8 antennas, 4 layers, ``FILT_MACS = 16``
     - ``dn_filt/tb_filt_m16``
     - 1 and 2
     - 9.1
   * - 8 antennas, 4 layers, ``FILT_MACS = 16``
     - ``dn_filt/tb_filt_m16``
     - 3 and 4
     - 11.0
   * - 24 antennas, 6 layers, ``FILT_MACS = 64``
     - ``dn_filt/tb_filt_six``
     - 1, 2, 3, 4 and 6
     - 25.0
   * - 16 antennas, 3 layers, ``FILT_MACS = 9``
     - ``dn_filt/tb_filt_three``
     - 1, 2 and 3
     - 17.0
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - ``dn_filt/tb_filt_narrow_six``
     - 1 and 2
     - 191.8
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - ``dn_filt/tb_filt_narrow_six``
     - 3 and 4
     - 194.2
   * - 24 antennas, 6 layers, ``FILT_MACS = 12``
     - ``dn_filt/tb_filt_narrow_six``
     - 6
     - 197.1

In wide builds such as ``NANT = 8`` with ``FILT_MACS = 16`` the front end sets
the rate of 3- and 4-layer granules, because its two sweeps over three blocks
outlast the eight antenna groups of pass one. In narrow builds the latency
over the two granules in flight sets the rate, because the serial gain stage
adds ``FILT_GAIN_GAP`` cycles per layer to it.

The H store is a ring of 96 granules on a one-read one-write RAM. ``dn_hin``
writes the slots of MMSE granules, and ``dn_wht`` writes the whitened slots of
IRC granules through a second port that is ready in every cycle in which
``dn_hin`` does not write. Both share the RAM write port. A slot is marked
complete at its last beat, and pass one reads the slots once each in ring
order, waiting for the head slot to be complete, because a whitened slot can
complete after later MMSE slots.

Weight banks
~~~~~~~~~~~~

``dn_wbank`` holds two banks, each on one-port RAMs with a word of
``NLAYER x EQ_ANT_PER_CYCLE`` weights, and a flop bitmap of present granules
that is cleared in one cycle when the producer acquires the bank. Every RAM
request (enable, write enable, address and write data) is registered in front
of the RAMs, so the RAM pins are driven from flops and the bank select logic
stays off the address net, which reaches every macro of a bank. The read data
goes to ``dn_eq`` straight from the RAM through the bank select, so the read
latency (``RD_LAT`` of ``dn_bank_if``) stays two cycles. A write reaches its
RAM one cycle after the producer offers it, which is still before the bank can
be read.

Data path
---------

Symbol buffer
~~~~~~~~~~~~~

``dn_rx`` registers each assembled RE and tags it in three more stages. It
matches the slot context and compares the RE's PRB against all 16 allocations
at once, then selects the covering allocation and forms the granule index,
framing and flags, and then writes the RE into the symbol buffer. The buffer
is two one-port RAM banks that take REs in turn by entry parity. Writes never
wait, and a read that falls on the bank being written waits one cycle. The
head RE is released when its bank is ready, or as late at its deadline.

Each RE carries its deadline as a 20-bit cycle stamp, which is compared with
the cycle counter modulo 2^20. Two more facts keep the late release exact for
any hold. The input side marks every RE of a symbol that began more than 2^16
cycles (the largest budget) before it, and the buffer counts the REs stored
before each of the last two age ticks, one tick every 2^16 cycles. A head RE
that is marked, or that is still counted at the older tick, has passed its
deadline. For every other head RE the stamps are less than 2^19 cycles apart,
so the modular comparison is right.

A head RE is matched to a bank by its slot tag and epoch only while its slot
can still hold one. The buffer counts the REs, stored or still in the tagging
stages, that were tagged before each of the last two slot boundaries, in the
same way. A head RE still counted at the older boundary belongs to a slot that
has expired whatever its number, so it matches no bank and leaves as late at
its deadline, even when a later slot with the same number has a ready bank.
The record of the last late RE is not set by such an RE, and it is dropped
once the current slot number is two or more past its slot tag, so a later slot
with the same number, symbol index and stamp is not released late by it.

The deadline signal to ``dn_hin`` has one entry per slot context. Two
registers hold the slot and deadline of the first waiting RE of each slot,
written from the second tagging stage, and each raises its entry once the
cycle count plus ``INTAKE_LEAD`` reaches that deadline. The entry stays high
until its slot is neither context, so the stamp never wraps under it.
``dn_hin`` closes the intake when either entry names its slot. While an intake
is open its waiting REs can leave only as late, so the first waiting RE stays
the oldest one.

A sample ``tlast`` inside an RE ends that RE early. It is stored with zero
data and ``TRUNCATED``, never waits for weights, and leaves zeroed like an RE
with a differing source epoch.

No RE is lost, duplicated or reordered in the buffer, and the oldest RE,
once past its deadline, leaves after at most ``4 + BEATS`` cycles in which the
output is ready. The bound checker of ``dn_rx`` asserts these properties in
every simulation, and ``formal/dn_rxbuf`` proves them on a small buffer (Test
plan, section Formal proofs).

Equalizer
~~~~~~~~~

``dn_eq`` takes the RE beats through a two-entry register slice
(``dn_skid``), so the bank acquire decision starts from registers and its
ready never reaches the symbol buffer's read enable in the same cycle. Only
the lanes of the build's antennas pass the slice.

``dn_eq`` acquires the bank of the head RE's slot and reads one antenna group
of weights per cycle, the read latency ahead of the samples. A bank is not
released while an RE of its slot is offered to the slice. It is released when
an RE of another known slot starts, or once it has expired and no RE is
waiting. An RE with an unknown slot tag does not release a bank, because the
next symbol of the bank's slot can still follow it.

For each bank, ``dn_eq`` counts the REs offered up to the last cycle in which
that bank was neither ready nor being read, or had expired, including the RE
still offered then. Each of these REs leaves as late if it names that bank.
This covers an RE that waits in the slice behind a stalled output while its
bank expires and a later slot with the same number and epoch makes the bank
ready again.

The multiply-accumulate work is split into one lane module (``dn_eq_mac``)
per layer. A lane has ``EQ_ANT_PER_CYCLE`` complex multipliers, an antenna
adder tree (``dn_eq_tree``) and an accumulator over the groups of an RE. Each
complex multiplier forms three real products, ``c(a + b)``, ``b(c + d)`` and
``a(d - c)`` for weight ``a + jb`` and sample ``c + jd``, and the sample sums
are taken while the samples wait for their weights. With two or more antennas
per cycle, the first level of the adder tree sums the products of two antennas
in one add. The multipliers are most of the unit's area.

With one antenna per cycle and an even ``NLAYER``, the unit has
``NLAYER / 2`` lanes and takes each antenna in two steps. Lane ``l`` serves
layer ``l`` in the first step and layer ``l + NLAYER / 2`` in the second, with
an accumulator for each. The weight word is read in both steps. An equalized
RE then takes ``2 x NANT`` cycles and a zeroed RE ``NANT`` cycles, 16 and 8 at
``NANT = 8`` (``make test-dn_eq``). Because zeroed REs keep the rate of one
antenna per cycle, the abort still completes within the bound given in the
Interface chapter, section Datapath abort.

The accumulators are followed by the exponent shift, rounding and saturation
(``dn_eq_round``). The rounders are shared over as many passes as the cycles
between two REs allow. At full size the real parts of an RE are rounded in one
cycle and the imaginary parts in the next, and at one antenna per cycle with
four layers a single rounder takes the eight parts one after another. A build
with one cycle per RE has a rounder for every part. The output FIFO keeps the
data and SINR of ``NLAYER`` layers only.

Output
~~~~~~

``dn_out`` is a two-entry skid buffer with the counters and interrupt logic.
Counter increments are registered before they are added, so an event in the
cycle of a counter clear is counted after the clear.

Control plane
-------------

``dn_cfg`` holds the shadow, active and previous tables in flops, because the
whole table is broadcast to the units. ``ID`` and ``VERSION`` read constants
of ``dn_pkg``, and ``PARAM`` reads the build parameters. ``dn_slot`` applies a
pending commit in the boundary cycle and keeps the two slot contexts.

``dn_seq`` validates a commit in exactly ``VAL_CYCLES`` cycles of a step
counter. Steps 1 to 16 select one allocation each, and in the next cycle its
fields, PRB range and enabled antennas are checked and its PRB range is
compared with every lower-index enabled allocation at once. The same pass
lays out the granule list (granule counts, list bases and padded sizes),
counts the covariance groups of each IRC allocation from its PRB count and
``COV_GROUP`` and gives them their bases at the head of the list, and marks
the list positions that end an inverter block. The estimate unit
``dn_seq_est`` starts at step 18, and its budget result is taken at step
``VAL_CYCLES - 2``. The bound checker of ``dn_seq`` asserts that the estimate
has ended when the result is reported.

``dn_seq_est`` computes the recurrence of the Arithmetic chapter (section
Cycle estimate). It walks the allocations again and adds the granules of one
allocation to the open block in each cycle. It then closes the block in seven
states (front, seek, sum, invert, begin, filter and finish), where the seek
state takes one more cycle for each earlier block that it steps over. Every
cost term that depends only on a layer count or a padded size is a table
built at elaboration from the build parameters, the filter functions and the
unit timing constants of ``dn_pkg``, so the walk needs only adders,
comparators and a few small multiplies. For the ring limits the unit keeps
the list range, last layer count, room time and release time of up to 32
earlier blocks in flops, and its seek pointer only moves forward over them.

For a table with IRC allocations the walk takes an IRC allocation one
covariance group at a time. For each group it forms the cycle at which the
group starts in ``dn_cinv_core``, no sooner than the last beat of its entry,
the start of the group before it, a free core context and the release of the
inverse ring entry that it reuses, and from that the cycle of its inverse. The
front count is then stepped by runs of granules of one allocation and one
group, the first granule of a group waiting for the inverse, and an MMSE
granule behind an IRC one waiting out the whitening. The costs of the
covariance intake, inversion and whitening are the package functions named
in the Arithmetic chapter (section Cycle estimate).

Datapath abort
--------------

An accepted ``ABORT`` write reaches every unit one cycle later as a single
start pulse from ``dn_slot``. ``dn_slot`` marks the current and previous slot
contexts as aborted and toggles a one-bit abort generation. The weight path is
cleared by holding ``dn_gram``, ``dn_inv`` and ``dn_filt`` in reset for that
cycle, together with ``dn_cinv`` and ``dn_wht``, while ``dn_hin`` empties
its granule store, H store pointers and covariance store slots and
``dn_wbank`` frees the producer bank and every ready bank, so both sides of
each link restart from empty together. ``dn_hin`` then drops every granule of
an aborted slot at its first beat.

In the data path, ``dn_rx`` stores the abort generation with every RE. An RE
whose generation is older than the current one, or that was tagged with an
aborted context, leaves the buffer at once as aborted. REs that are in the
register slice of ``dn_eq`` at the start pulse have left the buffer but not
started, so ``dn_eq`` aborts them as they start. ``dn_eq`` counts the REs it
holds at the start pulse and zeroes them as they leave its output FIFO, so
only the two REs already in ``dn_out`` leave unchanged. Completion is tracked
in ``dn_out``. Once ``dn_rx`` reports that no RE from before the abort is
left, the REs still in ``dn_eq`` and ``dn_out`` are counted down at the
output.

Memories
--------

Every RAM sits behind one of two wrappers in ``rtl/``, and both have a read
latency of one cycle. For the ASAP7 flow, ``syn/`` holds wrappers with the
same parameters and ports that keep a small array in flops and tile a larger
one from macros. The ASAP7 implementation chapter (section Memories) gives the
size up to which an array stays in flops and the rule by which the macro shape
is chosen.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Wrapper
     - Ports
     - ASAP7 macros of a larger array
   * - ``dn_ram_1p``
     - One port that reads or writes
     - One-port ``fakeram7`` macros
   * - ``dn_ram_1r1w``
     - One read and one write port. A read of the address written in the same
       cycle returns the old word.
     - ``fakeregfile`` register-file macros, with the write mask tied high

The table gives every wrapper instance of the design as Yosys with
``read_slang`` elaborates it at the two build sizes, as words x bits, and the
macros of each instance.

.. list-table::
   :header-rows: 1
   :widths: 17 15 7 19 15 27

   * - Memory
     - Module
     - Wrapper
     - Full size
     - Layout size
     - Macros per instance, full and layout size
   * - Symbol buffer banks
     - ``dn_rx``
     - 1p
     - 2 of 1,638 x 1,093
     - 2 of 150 x 325
     - 29 ``fakeram7_2048x39``, 2 ``fakeram7_256x256``
   * - Weight RAMs
     - ``dn_wbank``
     - 1p
     - 2 of 546 x 4,608
     - 2 of 200 x 144
     - 54 ``fakeram7_256x256``, 1 ``fakeram7_256x256``
   * - Granule metadata
     - ``dn_wbank``
     - 1p
     - 2 of 273 x 200
     - 2 of 25 x 104
     - 2 ``fakeram7_256x256``, flops
   * - H store
     - ``dn_filt``
     - 1r1w
     - 1,536 x 512
     - 192 x 512
     - 96 and 16 ``fakeregfile_128x64``
   * - H copy
     - ``dn_filt_pass1``
     - 1r1w
     - 256 x 256
     - 33 x 128
     - 8 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``
   * - ``G`` rows
     - ``dn_filt_pass1``
     - 1r1w
     - 256 x 704
     - 64 x 86
     - 22 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``
   * - Normalized rows
     - ``dn_filt_pass2``
     - 1r1w
     - 256 x 384
     - 86 x 48
     - 12 and 1 ``fakeregfile_128x64``
   * - Entry FIFO
     - ``dn_gram``
     - 1r1w
     - 116 x 76
     - 64 x 76
     - 2 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``
   * - Block descriptors
     - ``dn_inv_seq``
     - 1r1w
     - 64 x 8
     - 64 x 8
     - Flops
   * - Input ring rows
     - ``dn_inv_aring``
     - 1r1w
     - 64 x 1,752
     - 64 x 504
     - 28 and 8 ``fakeregfile_64x64``
   * - Ring headers
     - ``dn_inv_aring``, ``dn_inv_oring``
     - 1r1w
     - 2 of 64 x 125
     - 2 of 64 x 125
     - 2 ``fakeregfile_64x64``
   * - Output ring lanes
     - ``dn_inv_oring``
     - 1r1w
     - 10 of 64 x 202
     - 3 of 64 x 202
     - 4 ``fakeregfile_64x64``
   * - Feedback banks
     - ``dn_inv_fbank``
     - 1p
     - 17 of 32 x 202
     - None
     - 1 ``fakeram7_64x256``
   * - Operand and result delay lines
     - ``dn_inv_dline``
     - 1r1w
     - 6 of 128 x 202, 7 of 64 x 202, 10 of 32 x 202
     - 8 of 32 x 202
     - 4 ``fakeregfile_128x64`` (128 words), else 4 ``fakeregfile_64x64``
   * - Floor and flag delay lines
     - ``dn_inv_dline``
     - 1r1w
     - 64 x 24
     - 8 x 24, 2 of 8 x 1
     - Flops
   * - Output FIFO
     - ``dn_eq``
     - 1r1w
     - 32 x 417
     - 32 x 225
     - 7 and 4 ``fakeregfile_64x64``
   * - Covariance store
     - ``dn_cinv``
     - 1r1w
     - 2,720 x 512
     - 72 x 512
     - Not synthesized, 8 ``fakeregfile_128x64``
   * - Covariance headers
     - ``dn_cinv``
     - 1r1w
     - 80 x 127
     - 18 x 127
     - Not synthesized, flops
   * - Working matrix columns
     - ``dn_cinv_xbuf``
     - 1r1w
     - 128 x 1,536
     - 16 x 384
     - Not synthesized, 6 ``fakeregfile_64x64``
   * - ``L`` columns and ``Vm`` rows
     - ``dn_cinv_core``
     - 1r1w
     - 8 of 32 x 1,536
     - 2 of 16 x 384
     - Not synthesized, 6 ``fakeregfile_64x64``
   * - Inverse ring banks
     - ``dn_wht_ring``
     - 1r1w
     - 32 of 128 x 48
     - 8 of 32 x 48
     - 1 ``fakeregfile_128x64``, flops
   * - Whitened entry RAMs
     - ``dn_wht_out``
     - 1r1w
     - 2 of 32 x 736
     - 2 of 32 x 88
     - 12 ``fakeregfile_64x64``, flops

``make synth`` has a group for each of ``dn_cinv`` and ``dn_wht``, but
neither has been run. The full-size macros of the ``dn_wht`` memories come
from a synthesis of its parts outside the make targets (known issue
``wht/synth-scope``). At the layout size ``make synth-layout`` maps the
``dn_cinv`` memories to 26 macros and keeps those of ``dn_wht`` in flops. The feedback banks exist only in builds of more than four layers. At
``INV_II = 1`` the flag delay lines are shift registers, so the full size has
no wrapper for them.

Some storage is kept in flops outside the wrappers, because it is read whole
or written in parts in one cycle. This is the granule store of ``dn_hin`` (two
granules, 16,384 bits at full size), the slot tables of ``dn_cfg``, the
granule contexts and inverse copies of ``dn_filt``, the ring headers of
``dn_cinv``, and in ``dn_wht`` the staged granule, the operand registers of the
MAC array and the two output buffers, each with ``Hn`` and ``Bm`` of one
granule (32,768 bits for both buffers at full size).
