// Tagged sample beats from the symbol buffer to the equalizer

interface dn_re_if #(
    parameter int NANT = 32
);
  import dn_pkg::*;

  localparam int BEATS = (NANT + BEAT_LANES - 1) / BEAT_LANES;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  logic valid;
  logic ready;
  logic [AXIS_IN_W-1:0] data;
  logic [BEAT_IDX_W-1:0] beat;
  logic re_last;

  // RE tags, constant over the beats of one RE
  logic [SLOT_W-1:0] slot;
  logic [EPOCH_W-1:0] epoch;
  logic [SYM_W-1:0] sym;
  logic [ALLOC_W-1:0] alloc;
  logic [GIDX_W-1:0] gidx;
  logic [LAYER_W-1:0] layers;
  logic [OSHIFT_W-1:0] out_shift;
  logic alloc_last;
  logic [FLAG_W-1:0] flags;
  logic bank;

  modport rx(
      output valid,
      input ready,
      output data,
      output beat,
      output re_last,
      output slot,
      output epoch,
      output sym,
      output alloc,
      output gidx,
      output layers,
      output out_shift,
      output alloc_last,
      output flags,
      output bank
  );

  modport eq(
      input valid,
      output ready,
      input data,
      input beat,
      input re_last,
      input slot,
      input epoch,
      input sym,
      input alloc,
      input gidx,
      input layers,
      input out_shift,
      input alloc_last,
      input flags,
      input bank
  );
endinterface
