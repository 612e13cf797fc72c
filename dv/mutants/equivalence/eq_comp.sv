// =============================================================================
// eq_comp.sv : compensator with registered outputs for equivalence
// =============================================================================

module eq_comp
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  cfg_t               i_cfg,
    input  logic               i_err_valid,
    input  verr_t              i_err_raw,
    input  verrf_t             i_err_filt,
    input  logic               i_itot_valid,
    input  itot_t              i_itot,
    input  logic               i_share_valid,
    input  share_t             i_share,
    input  logic               i_ff_valid,
    input  ff_t                i_ff,
    input  logic               i_ff_stale,
    input  logic               i_rv_valid,
    input  rv_t                i_rv,
    input  logic               i_rv_ok,
    input  logic               i_rail_run,
    input  logic               i_phases_ready,
    input  logic               i_trunc_flag,
    output logic               o_accept,
    input  bank_t              i_bank,
    input  logic               i_bank_change,
    input  logic               i_coef_commit,
    input  bank_t              i_coef_commit_bank,
    input  logic               i_drop_clr,
    output logic               o_duty_valid,
    output duty_t              o_duty,
    output loop_state_e        o_loop_state,
    output logic               o_fast,
    output logic               o_ss_skip,
    output logic               o_e_valid,
    output err_t               o_e,
    output droop_t             o_droop,
    output ufix_t              o_u,
    output ufix_t              o_integ,
    output logic        [15:0] o_drop_count,
    output logic               o_coef_pending
);

  logic               accept;
  logic               duty_valid;
  duty_t              duty;
  loop_state_e        loop_state;
  logic               fast;
  logic               ss_skip;
  logic               e_valid;
  err_t               e;
  droop_t             droop;
  ufix_t              u;
  ufix_t              integ;
  logic        [15:0] drop_count;
  logic               coef_pending;

  mrm_comp u_comp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_err_valid       (i_err_valid),
      .i_err_raw         (i_err_raw),
      .i_err_filt        (i_err_filt),
      .i_itot_valid      (i_itot_valid),
      .i_itot            (i_itot),
      .i_share_valid     (i_share_valid),
      .i_share           (i_share),
      .i_ff_valid        (i_ff_valid),
      .i_ff              (i_ff),
      .i_ff_stale        (i_ff_stale),
      .i_rv_valid        (i_rv_valid),
      .i_rv              (i_rv),
      .i_rv_ok           (i_rv_ok),
      .i_rail_run        (i_rail_run),
      .i_phases_ready    (i_phases_ready),
      .i_trunc_flag      (i_trunc_flag),
      .o_accept          (accept),
      .i_bank            (i_bank),
      .i_bank_change     (i_bank_change),
      .i_coef_commit     (i_coef_commit),
      .i_coef_commit_bank(i_coef_commit_bank),
      .i_drop_clr        (i_drop_clr),
      .o_duty_valid      (duty_valid),
      .o_duty            (duty),
      .o_loop_state      (loop_state),
      .o_fast            (fast),
      .o_ss_skip         (ss_skip),
      .o_e_valid         (e_valid),
      .o_e               (e),
      .o_droop           (droop),
      .o_u               (u),
      .o_integ           (integ),
      .o_drop_count      (drop_count),
      .o_coef_pending    (coef_pending)
  );

  // An output port takes the name of the register that drives it, and the
  // proof must keep the loop state register apart from its port. The extra
  // stage delays every output equally and leaves the comparison intact.
  always_ff @(posedge i_clk) begin
    o_accept       <= accept;
    o_duty_valid   <= duty_valid;
    o_duty         <= duty;
    o_loop_state   <= loop_state;
    o_fast         <= fast;
    o_ss_skip      <= ss_skip;
    o_e_valid      <= e_valid;
    o_e            <= e;
    o_droop        <= droop;
    o_u            <= u;
    o_integ        <= integ;
    o_drop_count   <= drop_count;
    o_coef_pending <= coef_pending;
  end

endmodule
