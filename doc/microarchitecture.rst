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
   * - Inverter rings and feedback (``dn_inv``)
     - about 0.5 M
     - 64-granule input and output rings, per-matrix banks for 32 granules
   * - Granule store (``dn_hin``)
     - 16 k
     - Two granules
