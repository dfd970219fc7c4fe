// Dunite-MMSE transaction model

#ifndef DN_MODEL_H
#define DN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// SystemVerilog imports, to be copied into the top-level testbench:
//
//   import "DPI-C" function int dn_m_init(input int nant, input int nlayer, input int nrb_max);
//   import "DPI-C" function void dn_m_reset();
//   import "DPI-C" function void dn_m_set_build(input int eq_ant_per_cycle, input int gram_macs, input int filt_macs, input int inv_ii);
//   import "DPI-C" function void dn_m_set_irc_timing(input int cinv_latency, input int cinv_follow, input int cinv_interval, input int cinv_contexts, input int wht_latency, input int wht_interval);
//   import "DPI-C" function void dn_m_set_latency(input int weight_latency);
//   import "DPI-C" function void dn_m_strobe(input longint cycle, input int sym_index, input int slot_num);
//   import "DPI-C" function int dn_m_active_epoch(input longint cycle);
//   import "DPI-C" function int dn_m_axil_write(input longint cycle, input int addr, input int data, input int strb);
//   import "DPI-C" function int dn_m_axil_read(input longint cycle, input int addr, output int data, output int known);
//   import "DPI-C" function int dn_m_est_beat(input longint cycle, input int tdata[16], input int tlast, input int tuser);
//   import "DPI-C" function int dn_m_smp_beat(input longint cycle, input int tdata[16], input int tlast, input int tuser);
//   import "DPI-C" function int dn_m_out_next(input longint cycle, output int tdata[8], output int tlast, output int tuser[5], output int tuser_known[5]);
//   import "DPI-C" function int dn_m_out_resolve(input int flags, output int tdata[8], output int tlast, output int tuser[5], output int tuser_known[5]);
//   import "DPI-C" function int dn_m_out_pending();
//   import "DPI-C" function void dn_m_smp_stall(input longint cycle);
//   import "DPI-C" function int dn_m_commit_result(output int code, output int alloc);
//   import "DPI-C" function longint dn_m_estimate();
//   import "DPI-C" function longint dn_m_estimate_whole(input int layers, input int gran_code, input int nrb);
//   import "DPI-C" function void dn_m_abort_done(input longint cycle);
//   import "DPI-C" function void dn_m_settle(input longint cycle);
//   import "DPI-C" function int dn_m_counter(input int index, output int known);
//   import "DPI-C" function int dn_m_irq_status(output int known);
//   import "DPI-C" function int dn_m_errors();
//   import "DPI-C" function string dn_m_message();
//
// Call order. Every call carries the cycle in which the event happens at the
// ports, counted from any fixed origin, and calls must come in cycle order.
// Within one cycle, make the calls in this order: dn_m_axil_read,
// dn_m_axil_write, dn_m_est_beat, dn_m_strobe, dn_m_smp_beat, dn_m_out_next,
// dn_m_smp_stall.
// This gives a read the value before a same-cycle write, a boundary the
// registers as written in its own cycle, and a sample RE whose last beat comes
// in a boundary cycle the contexts of the cycle after.
//
// dn_m_init sets the build parameters and resets the model. dn_m_reset is
// called for every cycle range with rst_n low (once is enough).
//
// dn_m_set_build gives the parallelism parameters that the cycle estimate
// needs. Call it after dn_m_init and before the first commit.
//
// dn_m_set_irc_timing gives the values of cinv_latency, cinv_follow_latency,
// cinv_interval, cinv_contexts, wht_latency and wht_interval of dn_pkg for the
// build. The cycle estimate of
// a table with an IRC allocation needs them.
//
// dn_m_set_latency gives the bound that the interface does not fix.
// weight_latency is the most cycles from the close of a slot's intake to its
// weights being usable. An RE whose outcome depends on a latency inside this
// bound is reported as ambiguous. Default: 4096.
//
// An estimate granule is judged at its first beat in the cycle the interface
// gives, and a granule whose last beat is accepted in cycle x - 1 of a close
// or later is dropped. A full granule store can delay a judgment, which the
// ports do not show. In builds of one beat a granule the model therefore
// leaves undecided a granule judged within 8 cycles of a timed close of its
// intake (before it, or after a close of the BUDGET timer), and in other
// builds one whose second beat comes at or after the close of the BUDGET
// timer it restarts. Every later granule of that slot is then undecided too.
//
// A beat with tuser[25] set starts a covariance entry when its allocation has
// IRC set in the table of the current or previous slot that it names. The
// model places it at its group's list position, inverts the group when the
// entry is accepted, and computes each IRC granule with the inverse of its
// group, or with COV_MISSING when the group is missing.
//
// dn_m_axil_write takes the cycle both address and data were accepted and
// returns BRESP. dn_m_axil_read takes the cycle the address was accepted,
// returns RRESP and gives the data and a mask of the bits whose value the
// model decides. Counters and interrupt bits driven by the data path are only
// decided after dn_m_settle. A read shows a counter event from cycle e + 2 of
// the interface, and dn_m_counter gives the value once every event already
// given to the model is shown.
//
// dn_m_est_beat and dn_m_smp_beat take each accepted beat. tdata[i] is bits
// 32i+31:32i. They return DN_M_OK, or DN_M_EARLY when the beat belongs to an
// estimate granule that had to wait with tready low.
//
// dn_m_out_next is called for every output beat accepted (tvalid and tready),
// with its cycle. It returns the expected beat: tdata[i] is bits 32i+31:32i,
// tuser[i] likewise, tlast is 0 or 1, or -1 when not decided. tuser_known
// masks the TUSER bits that must match. The return value is DN_M_OUT_NONE
// when no output beat is expected, DN_M_OUT_EXACT when data, tlast and the
// masked TUSER must match, and DN_M_OUT_AMBIGUOUS when only the RE's identity
// (slot, symbol, allocation, layers) is decided.
//
// dn_m_commit_result gives the validation result of the latest commit write,
// as the model decided it when the write was taken, with the allocation index
// that a rejection reports. It returns 0 when no commit has been written.
//
// dn_m_estimate gives the cycle estimate of the latest commit write before
// saturation, or -1 when its validation stopped ahead of the budget check.
// dn_m_estimate_whole gives the estimate of a table with one allocation of
// the given layer count and granularity code over PRBs 0 to nrb - 1, without
// a commit, so that a bench can size its symbols for the build.
// An RE of an aborted slot that may still carry its normal outcome returns
// DN_M_OUT_EITHER with nothing decided. So does an RE whose bank expired while
// it was in the block, which leaves LATE unless it had started in the
// equalizer. Call dn_m_out_resolve at once with the flags of the beat (bits
// 139:132 of TUSER), and compare the beat with what it returns as for
// dn_m_out_next. ABORTED selects the aborted outcome of the first case and
// LATE the late outcome of the second. Once an RE has left LATE by the
// expiry, every later RE of its slot is expected LATE.
//
// dn_m_smp_stall is called for every cycle out of reset in which
// s_axis_smp_tvalid is high and s_axis_smp_tready low. NRB_MAX x 12 REs then
// wait in the buffer, so when the newest REs in the block are all of the
// waiting kind, each of them is expected LATE if the boundary that expires
// its bank came before that cycle.
//
// dn_m_abort_done reports that the block showed a completed abort by the given
// cycle (ABORT read 0 or interrupt 8), for the cycles in which the interface
// leaves the completion open. A write to ABORT in such a cycle is an error.
//
// dn_m_settle declares that no sample, estimate or output beat is in flight
// since the given cycle. Counters and interrupt bits are then decided.
//
// dn_m_errors counts inconsistencies between the calls and the interface
// rules (a beat that had to wait, a sample symbol of the wrong length), and
// dn_m_message returns the latest one.

#define DN_M_OK 0
#define DN_M_EARLY 1
#define DN_M_ERROR 2

#define DN_M_OUT_NONE 0
#define DN_M_OUT_EXACT 1
#define DN_M_OUT_AMBIGUOUS 2
#define DN_M_OUT_EITHER 3

int dn_m_init(int nant, int nlayer, int nrb_max);
void dn_m_reset(void);
void dn_m_set_build(int eq_ant_per_cycle, int gram_macs, int filt_macs, int inv_ii);
void dn_m_set_irc_timing(int cinv_latency, int cinv_follow, int cinv_interval, int cinv_contexts,
                         int wht_latency, int wht_interval);
void dn_m_set_latency(int weight_latency);
void dn_m_strobe(long long cycle, int sym_index, int slot_num);
int dn_m_active_epoch(long long cycle);
int dn_m_axil_write(long long cycle, int addr, int data, int strb);
int dn_m_axil_read(long long cycle, int addr, int *data, int *known);
int dn_m_est_beat(long long cycle, const int *tdata, int tlast, int tuser);
int dn_m_smp_beat(long long cycle, const int *tdata, int tlast, int tuser);
int dn_m_out_next(long long cycle, int *tdata, int *tlast, int *tuser, int *tuser_known);
int dn_m_out_resolve(int flags, int *tdata, int *tlast, int *tuser, int *tuser_known);
int dn_m_out_pending(void);
void dn_m_smp_stall(long long cycle);
int dn_m_commit_result(int *code, int *alloc);
long long dn_m_estimate(void);
long long dn_m_estimate_whole(int layers, int gran_code, int nrb);
void dn_m_abort_done(long long cycle);
void dn_m_settle(long long cycle);
int dn_m_counter(int index, int *known);
int dn_m_irq_status(int *known);
int dn_m_errors(void);
const char *dn_m_message(void);

#ifdef __cplusplus
}
#endif

#endif
