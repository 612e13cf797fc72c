// =============================================================================
// mrm_dpi_pkg.sv : C reference model and plant imports
// =============================================================================

package mrm_dpi_pkg;

  // ---------------------------------------------------------------------------
  // Plant
  // ---------------------------------------------------------------------------
  import "DPI-C" function void mrm_plant_init(input int seed);
  import "DPI-C" function void mrm_plant_set(
    input string name,
    input real   value
  );
  import "DPI-C" function real mrm_plant_get(input string name);
  import "DPI-C" function void mrm_plant_step(
    input int pwm,
    input int en
  );
  import "DPI-C" function int mrm_plant_ready();
  import "DPI-C" function int mrm_plant_fault();
  import "DPI-C" function int mrm_plant_verr_valid();
  import "DPI-C" function int mrm_plant_verr_data();
  import "DPI-C" function int mrm_plant_vin_valid();
  import "DPI-C" function int mrm_plant_vin_data();
  import "DPI-C" function int mrm_plant_imon_valid();
  import "DPI-C" function int mrm_plant_imon_data(input int phase);

  // ---------------------------------------------------------------------------
  // Sense, divider and DPWM arithmetic
  // ---------------------------------------------------------------------------
  import "DPI-C" function int mrm_ref_ical(
    input int code,
    input int gain,
    input int offset
  );
  import "DPI-C" function int mrm_ref_avg_acc(
    input int acc,
    input int ical,
    input int shift
  );
  import "DPI-C" function int mrm_ref_raw_acc(
    input int racc,
    input int code,
    input int shift
  );
  import "DPI-C" function int mrm_ref_err_acc(
    input int facc,
    input int verr,
    input int shift
  );
  import "DPI-C" function int mrm_ref_vin_acc(
    input int vacc,
    input int vin,
    input int shift,
    input int first
  );
  import "DPI-C" function int mrm_ref_droop(
    input int itot,
    input int rll,
    input int ll_en
  );
  import "DPI-C" function void mrm_ref_div(
    input longint a,
    input longint d,
    input int q_w,
    output longint q,
    output longint r,
    output longint q_rnd,
    output int div_zero,
    output int overflow
  );
  import "DPI-C" function int mrm_ref_ff(
    input int vref,
    input int vinf
  );
  import "DPI-C" function int mrm_ref_share(
    input int itot,
    input int n8
  );
  import "DPI-C" function int mrm_ref_rcp(input int vref);
  import "DPI-C" function int mrm_ref_slot_offset(
    input int j,
    input int period,
    input int n
  );
  import "DPI-C" function int mrm_ref_oncount(
    input  int dp,
    input  int period,
    input  int acc_in,
    input  int min_on,
    input  int min_off,
    input  int skip_mode,
    output int acc_out,
    output int skipped
  );

  import "DPI-C" function int mrm_ref_pulse(
    input  int dp,
    input  int period,
    input  int first,
    input  int step,
    input  int acc_in,
    input  int carry_in,
    input  int min_on,
    input  int min_off,
    input  int oc_hold,
    input  int open_skip,
    input  int output_rule,
    output int acc_out,
    output int carry_out,
    output int skipped,
    output int row
  );
  import "DPI-C" function void mrm_ref_ramp_steps(
    input  int itot,
    input  int n,
    output int r_out,
    output int r_in
  );
  import "DPI-C" function int mrm_ref_ramp_on(
    input int n_out,
    input int r_out,
    input int n_in,
    input int r_in,
    input int m
  );
  import "DPI-C" function int mrm_ref_output_rule(
    input int skip_mode,
    input int loop_state,
    input int ss_skip,
    input int ramp_in,
    input int member_mask,
    input int dcm_mask
  );

  // ---------------------------------------------------------------------------
  // Compensator
  // ---------------------------------------------------------------------------
  import "DPI-C" function void mrm_ref_comp_reset();
  import "DPI-C" function void mrm_ref_comp_cfg(
    input int duty_min,
    input int duty_max,
    input int ss_step,
    input int ss_timeout,
    input int vref,
    input int skip_en,
    input int period,
    input int min_on,
    input int fp_entry,
    input int fp_exit,
    input int fp_slope,
    input int slope_en,
    input int fp_max_on,
    input int fp_holdoff
  );
  import "DPI-C" function void mrm_ref_comp_skip_margin(input int skip_margin);
  import "DPI-C" function void mrm_ref_comp_share(
    input longint cycle,
    input int share,
    input int period,
    input int skip_k
  );
  import "DPI-C" function void mrm_ref_comp_settle(
    input int settle_band,
    input int settle_count
  );
  import "DPI-C" function int mrm_ref_comp_sample(
    input longint cycle,
    input int err_raw,
    input int err_filt,
    input int phases_ready,
    input int trunc
  );
  import "DPI-C" function void mrm_ref_comp_duty(input longint cycle);
  import "DPI-C" function void mrm_ref_comp_rail(
    input longint cycle,
    input int rail_run
  );
  import "DPI-C" function void mrm_ref_comp_ff(
    input longint cycle,
    input int ff_valid,
    input int ff,
    input int ff_stale
  );
  import "DPI-C" function void mrm_ref_comp_rv(
    input longint cycle,
    input int rv_valid,
    input int rv,
    input int rv_ok
  );
  import "DPI-C" function void mrm_ref_comp_itot(
    input longint cycle,
    input int itot,
    input int rll,
    input int ll_en,
    input int ll_k
  );
  import "DPI-C" function void mrm_ref_comp_bank(
    input longint cycle,
    input int bank
  );
  import "DPI-C" function void mrm_ref_comp_commit(
    input longint cycle,
    input int bank,
    input int ki,
    input int b0,
    input int b1,
    input int b2,
    input int a1,
    input int a2,
    input int g
  );
  import "DPI-C" function longint mrm_ref_comp_get(input string name);

  // ---------------------------------------------------------------------------
  // Load estimate and current balance
  // ---------------------------------------------------------------------------
  import "DPI-C" function void mrm_ref_est_reset();
  import "DPI-C" function int mrm_ref_est_update(
    input int itot,
    input int k
  );
  import "DPI-C" function void mrm_ref_bal_reset();
  import "DPI-C" function void mrm_ref_bal_phase(
    input int phase,
    input int avg,
    input int state,
    input int truncated
  );
  import "DPI-C" function void mrm_ref_bal_update(
    input int share,
    input int kp,
    input int ki,
    input int lim,
    input int fast
  );
  import "DPI-C" function int mrm_ref_bal_trim(input int phase);
  import "DPI-C" function int mrm_ref_bal_acc(input int phase);

  // ---------------------------------------------------------------------------
  // Compensator design and real-valued twin
  // ---------------------------------------------------------------------------
  import "DPI-C" function void mrm_ref_design(
    input  int  nphase,
    input  int  period,
    input  real vin,
    output int  ki,
    output int  b0,
    output int  b1,
    output int  b2,
    output int  a1,
    output int  a2,
    output int  g
  );
  import "DPI-C" function void mrm_twin_reset();
  import "DPI-C" function void mrm_twin_load(
    input int ki,
    input int b0,
    input int b1,
    input int b2,
    input int a1,
    input int a2
  );
  import "DPI-C" function void mrm_twin_state(
    input longint integ,
    input longint p1,
    input longint p2,
    input longint e1,
    input longint e2
  );
  import "DPI-C" function real mrm_twin_update(input real e);
  import "DPI-C" function real mrm_twin_duty(
    input real u,
    input int  ff
  );

endpackage
