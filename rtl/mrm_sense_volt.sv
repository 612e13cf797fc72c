// =============================================================================
// mrm_sense_volt.sv : output-error path and Vin filter
// =============================================================================

module mrm_sense_volt
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  cfg_t   i_cfg,
    input  logic   i_verr_valid,
    input  verr_t  i_verr_data,
    input  logic   i_vin_valid,
    input  vin_t   i_vin_data,
    output logic   o_err_valid,
    output verr_t  o_err_raw,
    output verrf_t o_err_filt,
    output logic   o_vinf_valid,
    output vinf_t  o_vinf
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int ESTEP_W = VERRF_W + 1;
  localparam int VSTEP_W = VIN_ACC_W + 1;
  localparam int VOUT_SHIFT = VIN_ACC_FRAC - VINF_FRAC;

  // Each unit takes the whole configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Error sample and filter
  // ---------------------------------------------------------------------------
  logic                      err_valid_r;
  verr_t                     err_raw_r;
  verrf_t                    facc_r;
  verrf_t                    err_target;
  logic signed [ESTEP_W-1:0] err_step;
  verrf_t                    err_sum;

  assign err_target = {i_verr_data, VERRF_FRAC'(0)};
  assign err_step = $signed(
      {err_target[VERRF_W-1], err_target}
  ) - $signed(
      {facc_r[VERRF_W-1], facc_r}
  );
  assign err_sum = facc_r + VERRF_W'(err_step >>> i_cfg.err_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_raw_r   <= '0;
      facc_r      <= '0;
    end else begin
      err_valid_r <= i_verr_valid;
      if (i_verr_valid) begin
        err_raw_r <= i_verr_data;
        facc_r    <= (i_cfg.err_shift == '0) ? err_target : err_sum;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_raw   = err_raw_r;
  assign o_err_filt  = facc_r;

  // ---------------------------------------------------------------------------
  // Vin filter
  // ---------------------------------------------------------------------------
  logic                        vin_seen_r;
  logic                        vinf_valid_r;
  logic        [VIN_ACC_W-1:0] vacc_r;
  logic        [VIN_ACC_W-1:0] vin_target;
  logic signed [  VSTEP_W-1:0] vin_step;
  logic        [VIN_ACC_W-1:0] vin_sum;

  assign vin_target = {i_vin_data, VIN_ACC_FRAC'(0)};
  assign vin_step   = $signed({1'b0, vin_target}) - $signed({1'b0, vacc_r});
  assign vin_sum    = vacc_r + VIN_ACC_W'(vin_step >>> i_cfg.vin_shift);

  // The first sample after reset loads the accumulator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vin_seen_r   <= 1'b0;
      vinf_valid_r <= 1'b0;
      vacc_r       <= '0;
    end else begin
      vinf_valid_r <= i_vin_valid;
      if (i_vin_valid) begin
        vin_seen_r <= 1'b1;
        vacc_r     <= vin_seen_r ? vin_sum : vin_target;
      end
    end
  end

  assign o_vinf_valid = vinf_valid_r;
  assign o_vinf       = vacc_r[VOUT_SHIFT+:VINF_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_err_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verr_valid |=> o_err_valid);
  a_err_from_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> $past(i_verr_valid));

  a_vinf_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vin_valid |=> o_vinf_valid);
  a_vinf_from_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vinf_valid |-> $past(i_vin_valid));

  a_vinf_zero_before_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vin_seen_r |-> (o_vinf == '0));
`endif

endmodule
