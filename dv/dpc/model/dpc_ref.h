// =============================================================================
// dpc_ref.h : DPC cycle model and plant, C interface
// =============================================================================

#ifndef DPC_REF_H
#define DPC_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DPC_NS_MAX      8
#define DPC_NC_MAX      16
#define DPC_SEQ_LEN     32

#define DPC_RESP_OKAY   0
#define DPC_RESP_SLVERR 2

#define DPC_STATE_OFF   0
#define DPC_STATE_ON    1
#define DPC_STATE_DRAIN 2

// Edges already stepped that an access may reach back over
#define DPC_REF_LAG_MAX 4

// -----------------------------------------------------------------------------
// Model control
// -----------------------------------------------------------------------------
// Every argument and result is a 32-bit or 64-bit integer so that the calls
// map directly onto DPI int and longint.
//
// dpc_ref_reset puts every register in its reset value. dpc_ref_step is then
// called once for every rising clock edge, with the port values sampled at
// that edge, i_rst_n included. The model contains the two-flop reset
// synchronizer and the two-stage alert synchronizer of the top level, so
// i_rst_n and i_alert are passed as they are at the ports.
//
// A bus access acts at one edge (DPC Block Specification, section 2.2). lag 0
// applies it at the next edge that dpc_ref_step computes. lag k (1 to
// DPC_REF_LAG_MAX) applies it at the edge k steps back: the model restores
// its state from before that edge and replays the steps since with their
// recorded inputs. A read returns the register values held in the cycle
// before its edge and applies its side effect (a clear or a snapshot) at the
// edge. Several accesses at one edge act in the order of the calls.
void    dpc_ref_reset(int32_t ns, int32_t nc);
int32_t dpc_ref_write(int32_t addr, int32_t data, int32_t strb, int32_t lag);
int32_t dpc_ref_read(int32_t addr, int32_t *data, int32_t lag);

// sns_valid: bit s is sensor s. sns_code: bits 8s+7..8s are sensor s.
void    dpc_ref_step(int32_t rst_n, int32_t sns_valid, int64_t sns_code,
                     int32_t tlm_valid, int32_t tlm_volt, int32_t tlm_curr,
                     int32_t alert);

// -----------------------------------------------------------------------------
// Outputs after the last edge
// -----------------------------------------------------------------------------
int32_t dpc_ref_level(int32_t cluster);
int32_t dpc_ref_issue_en(void);
int32_t dpc_ref_irq(void);
int32_t dpc_ref_state(void);
int32_t dpc_ref_cause(void);

// -----------------------------------------------------------------------------
// Cap updates
// -----------------------------------------------------------------------------
// dpc_ref_commits counts the commit edges since reset (strobe and split-only
// updates), and dpc_ref_committed is 1 when the last edge was one.
// dpc_ref_commit_kind gives 1 for a strobe update and 2 for a split-only one.
int32_t dpc_ref_commits(void);
int32_t dpc_ref_committed(void);
int32_t dpc_ref_commit_kind(void);

// -----------------------------------------------------------------------------
// Named values after the last edge
// -----------------------------------------------------------------------------
// index selects the sensor, cluster or class and is ignored otherwise. An
// unknown name returns -1 and prints one message.
//
//   power avg_short avg_long avg_short_acc avg_long_acc energy
//   pl1_demand pl2_demand icc_demand cap_demand dmax updates
//   pl1_integ pl2_integ                          integrators, u29
//   cap_level[c] target[c] cluster_sev[c] blocked[c] level[c]
//   sev[s] sns_stale[s] min_code[s] events[s]
//   tlm_stale tlm_last interval peak_curr overruns hold_full busy
//   since alert_sync counter state cause irq issue_en
//   launches                                     launch edges since reset
int64_t dpc_ref_get(const char *name, int32_t index);

// -----------------------------------------------------------------------------
// Values for the cover points
// -----------------------------------------------------------------------------
// dpc_ref_peek reads one value after the last edge by number, without the
// name look-up of dpc_ref_get, because the cover points read about a hundred
// values every cycle. index selects the register address (DPC_PEEK_REG),
// sensor, cluster or class. The op values are the operand copy of the update
// launched last, which after a commit edge is the update just committed.
enum {
  DPC_PEEK_REG,            // register value as a read returns it, no side effect
  DPC_PEEK_RESET_DONE,     // internal reset released
  DPC_PEEK_STATE,
  DPC_PEEK_CAUSE,
  DPC_PEEK_ALERT_SYNC,
  DPC_PEEK_TARGET,         // [c] target for the next edge
  DPC_PEEK_DROOP_LEVEL,    // [c]
  DPC_PEEK_CAP_LEVEL,      // [c]
  DPC_PEEK_LEVEL,          // [c]
  DPC_PEEK_HOLD_CNT,       // [c]
  DPC_PEEK_CLUSTER_SEV,    // [c]
  DPC_PEEK_SEV,            // [s] present severity
  DPC_PEEK_SNS_STALE,      // [s]
  DPC_PEEK_SNS_VALID,      // [s] registered valid bit
  DPC_PEEK_SAMPLE_SEV,     // [s] severity of the registered code, enabled or not
  DPC_PEEK_TLM_STALE,
  DPC_PEEK_SINCE,
  DPC_PEEK_HOLD_FULL,
  DPC_PEEK_LAUNCHES,
  DPC_PEEK_OVERRUNS,
  DPC_PEEK_COMMITTED,
  DPC_PEEK_COMMIT_KIND,
  DPC_PEEK_OP_STALE,
  DPC_PEEK_OP_CLASS_MAP,
  DPC_PEEK_OP_CEIL,        // [class]
  DPC_PEEK_OP_SAFE_DEMAND,
  DPC_PEEK_OP_CTRL,
  DPC_PEEK_CAP_DEMAND,
  DPC_PEEK_PL1_DEMAND,
  DPC_PEEK_PL2_DEMAND,
  DPC_PEEK_ICC_DEMAND,
  DPC_PEEK_DMAX,
  DPC_PEEK_PL1_INTEG,
  DPC_PEEK_PL2_INTEG,
  DPC_PEEK_ENERGY,
  DPC_PEEK_ENERGY_SNAP
};
int64_t dpc_ref_peek(int32_t item, int32_t index);

// -----------------------------------------------------------------------------
// Plant
// -----------------------------------------------------------------------------
// dpc_plant_init sets the default parameters and seeds every noise source.
// Parameters are changed by name before or between steps (dpc_plant.h lists
// them). dpc_plant_step advances one clock period with the issue enables
// held in that cycle and returns nothing. The sensor and telemetry outputs
// are then the values to drive on the ports in the next cycle.
void    dpc_plant_init(int32_t ns, int32_t nc, int32_t seed);
void    dpc_plant_set(const char *name, double value);
double  dpc_plant_get(const char *name);
void    dpc_plant_workload(int32_t cluster, double workload);
void    dpc_plant_step(int32_t issue_en);

int32_t dpc_plant_sns_valid(void);
int64_t dpc_plant_sns_code(void);
int32_t dpc_plant_tlm_valid(void);
int32_t dpc_plant_tlm_volt(void);
int32_t dpc_plant_tlm_curr(void);

#ifdef __cplusplus
}
#endif

#endif
