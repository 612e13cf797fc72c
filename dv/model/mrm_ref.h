// =============================================================================
// mrm_ref.h : transaction-level reference model of the controller
// =============================================================================

#ifndef MRM_REF_H
#define MRM_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Operators
// -----------------------------------------------------------------------------
int64_t ref_asr(int64_t x, int s);
int64_t ref_rnd(int64_t x, int s);
int64_t ref_sat(int64_t x, int width);
int64_t ref_usat(int64_t x, int width);
int64_t ref_term(int64_t c, int64_t x, int s);
int64_t ref_sext(int64_t x, int width);

// -----------------------------------------------------------------------------
// Sense front end
// -----------------------------------------------------------------------------
int64_t ref_ical(int64_t code, int64_t gain, int64_t offset);
int64_t ref_avg_acc(int64_t acc, int64_t ical, int shift);
int64_t ref_raw_acc(int64_t racc, int64_t code, int shift);
int64_t ref_err_acc(int64_t facc, int64_t verr, int shift);
int64_t ref_vin_acc(int64_t vacc, int64_t vin, int shift, int first);
int64_t ref_droop(int64_t itot, int64_t rll, int ll_en);
int64_t ref_droop_filter(int64_t *xf, int64_t itot, int64_t rll_reg, int ll_en);

// -----------------------------------------------------------------------------
// Divider and its clients
// -----------------------------------------------------------------------------
typedef struct {
  int64_t q;
  int64_t rem;
  int64_t q_rnd;
  int     div_zero;
  int     overflow;
} ref_div_t;

ref_div_t ref_div(int64_t a, int64_t d, int q_width);
int64_t   ref_ff(int64_t vref, int64_t vinf);
int64_t   ref_share(int64_t itot, int64_t n8);
int64_t   ref_rcp(int64_t vref);

// -----------------------------------------------------------------------------
// DPWM
// -----------------------------------------------------------------------------
int64_t ref_slot_offset(int64_t j, int64_t period, int64_t n);
int64_t ref_oncount(int64_t dp, int64_t period, int64_t acc_in, int64_t min_on,
                    int64_t min_off, int skip_mode, int64_t *acc_out, int *skipped);

// Rows of the period table of a light-load period start, numbered as before
// the row that raised short on-counts in forced conduction was removed
enum {
  REF_ROW_OC_HOLD = 1, REF_ROW_OPEN_SKIP = 2, REF_ROW_OUTPUT = 3, REF_ROW_FULL = 4,
  REF_ROW_CARRIED = 6, REF_ROW_COLLECT = 7
};

typedef struct {
  int64_t on;
  int64_t acc;
  int64_t carry;
  int     skipped;
  int     row;
} ref_pulse_t;

ref_pulse_t ref_pulse(int64_t dp, int64_t period, int first, int64_t step, int64_t acc_in,
                      int64_t carry_in, int64_t min_on, int64_t min_off, int oc_hold,
                      int open_skip, int output_rule);

// Ramp steps of a joining or leaving phase
typedef struct {
  int64_t q;
  int64_t r_out;
  int64_t r_in;
} ref_ramp_t;

ref_ramp_t ref_ramp_steps(int64_t itot, int n);
int64_t    ref_ramp_on(int n_out, int64_t r_out, int n_in, int64_t r_in, int m);
int         ref_output_rule(int skip_mode, int loop_state, int ss_skip, int ramp_in,
                            unsigned member_mask, unsigned dcm_mask);

// -----------------------------------------------------------------------------
// Compensator
// -----------------------------------------------------------------------------
enum {
  REF_LOOP_OFF = 0, REF_LOOP_WAIT = 1, REF_LOOP_SS_OPEN = 2, REF_LOOP_CLOSED = 3,
  REF_LOOP_SS_CLOSED = 6
};
enum { REF_FP_IDLE = 0, REF_FP_ACTIVE = 1, REF_FP_HOLDOFF = 2 };

#define REF_DROOP_QUEUE   8
#define REF_DUTY_LATENCY  18
#define REF_RCP_DIVIDEND  INT64_C(27487790694)
#define REF_SETTLE_BAND   256
#define REF_SETTLE_COUNT  25
#define REF_SETTLE_MAX    255
#define REF_SKIP_MARGIN   16
#define REF_SKIP_K        114
#define REF_FLAG_WINDOW   16
#define REF_SS_COUNT_MAX  ((INT64_C(1) << 24) - 1)

typedef struct {
  int64_t ki, b0, b1, b2, a1, a2, g;
} ref_coef_t;

typedef struct {
  int64_t duty_min, duty_max, ss_step, ss_timeout, vref, period, min_on;
  int64_t fp_entry, fp_exit, fp_slope, fp_max_on, fp_holdoff;
  int64_t settle_band, settle_count, skip_margin, skip_k;
  int     slope_en, skip_en;
} ref_comp_cfg_t;

typedef struct {
  ref_comp_cfg_t cfg;
  ref_coef_t     bank[4];
  int            active;

  // requests waiting for an update boundary
  int            bank_pending;
  int            bank_next;
  int            commit_pending;
  int            commit_bank;
  ref_coef_t     commit_coef;

  // held inputs
  int64_t        ff;
  int            ff_seen;
  int            ff_stale;
  int64_t        rv;
  int64_t        rv_next;
  int64_t        rv_due;
  int            rv_ok;
  int64_t        droop;
  int64_t        droop_xf;
  int64_t        droop_due[REF_DROOP_QUEUE];
  int64_t        droop_next[REF_DROOP_QUEUE];
  int            droop_head;
  int            droop_count;

  // loop state
  int            state;
  int            state_shown;
  int            in_flight;
  int64_t        stop_cycle;
  int            have_accept;
  int64_t        last_accept;
  int64_t        drops;
  int64_t        updates;
  int64_t        ss_count;
  int64_t        window[REF_FLAG_WINDOW];
  int64_t        window_sum;
  int64_t        pulse_term;
  int64_t        pulse_term_next;
  int64_t        pulse_term_due;
  int            out_flag;
  int64_t        out_margin;
  int64_t        integ;
  int64_t        e1, e2, p1, p2;
  int64_t        ramp;
  int64_t        tgt;
  int64_t        tstep;
  int            high;
  int            low;
  int            fp_state;
  int64_t        fp_count;
  int64_t        settle;
  int64_t        raw_prev;
  int            ss_skip;

  // results of the latest update
  int64_t        out_duty;
  int64_t        out_ed;
  int64_t        out_e;
  int64_t        out_droop;
  int64_t        out_um;
  int64_t        out_u;
  int64_t        out_i;
  int64_t        out_p;
  int64_t        out_i_after;
  int64_t        out_u_after;
  int            out_state;
  int            out_trunc;
  int            out_fast;
  int64_t        out_slope;
  int            out_armed;
  int            out_reinit;
  int            out_shift;
  int            out_handover;
  int            out_release;
  int            out_aborted;
  int            out_timeout;

  // duty register and reported u and I (DUTY, COMP_U, COMP_I), as they read
  // once the latest duty or rail event has taken effect
  int64_t        duty_reg;
  int64_t        u_reg;
  int64_t        i_reg;
} ref_comp_t;

void    ref_comp_reset(ref_comp_t *c);
void    ref_comp_cfg(ref_comp_t *c, const ref_comp_cfg_t *cfg);
int     ref_comp_sample(ref_comp_t *c, int64_t cycle, int64_t err_raw, int64_t err_filt,
                        int phases_ready, int trunc);
void    ref_comp_duty(ref_comp_t *c, int64_t cycle);
void    ref_comp_rail(ref_comp_t *c, int64_t cycle, int rail_run);
void    ref_comp_ff(ref_comp_t *c, int64_t cycle, int ff_valid, int64_t ff, int ff_stale);
void    ref_comp_rv(ref_comp_t *c, int64_t cycle, int rv_valid, int64_t rv, int rv_ok);
// rll_reg is the RLL register, LL_K in [19:16]
void    ref_comp_itot(ref_comp_t *c, int64_t cycle, int64_t itot, int64_t rll_reg, int ll_en);
void    ref_comp_bank(ref_comp_t *c, int64_t cycle, int bank);
void    ref_comp_share(ref_comp_t *c, int64_t cycle, int64_t share, int64_t period, int64_t skip_k);
void    ref_comp_commit(ref_comp_t *c, int64_t cycle, int bank, const ref_coef_t *coef);
int64_t ref_comp_get(const ref_comp_t *c, const char *name, int *found);

// -----------------------------------------------------------------------------
// Load estimate and current balance
// -----------------------------------------------------------------------------
enum {
  REF_PH_OFF = 0, REF_PH_WAKING = 1, REF_PH_RAMP_IN = 2, REF_PH_ON = 3,
  REF_PH_RAMP_OUT = 4, REF_PH_OFF_WAIT = 5
};

typedef struct {
  int64_t acc;
} ref_est_t;

typedef struct {
  int64_t avg[8];
  int     state[8];
  int     held[8];
  int64_t tacc[8];
  int64_t trim[8];
} ref_bal_t;

void    ref_est_reset(ref_est_t *est);
int64_t ref_est_update(ref_est_t *est, int64_t itot, int k);
void    ref_bal_reset(ref_bal_t *bal);
void    ref_bal_phase(ref_bal_t *bal, int phase, int64_t avg, int state, int held);
void    ref_bal_update(ref_bal_t *bal, int64_t share, int64_t kp, int64_t ki, int64_t lim,
                       int fast);

// -----------------------------------------------------------------------------
// Compensator design and real-valued twin
// -----------------------------------------------------------------------------
void ref_design(int nphase, int period, double vin, ref_coef_t *coef);
void ref_design_margins(int nphase, int period, double vin, double *fc, double *pm, double *gm);

typedef struct {
  double ki, b0, b1, b2, a1, a2;
  double integ, e1, e2, p1, p2;
} ref_twin_t;

void   ref_twin_reset(ref_twin_t *t);
void   ref_twin_load(ref_twin_t *t, const ref_coef_t *coef);
void   ref_twin_state(ref_twin_t *t, int64_t integ, int64_t p1, int64_t p2, int64_t e1, int64_t e2);
double ref_twin_update(ref_twin_t *t, double e);
double ref_twin_duty(double u, int64_t ff);

#ifdef __cplusplus
}
#endif

#endif
