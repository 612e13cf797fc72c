// =============================================================================
// mrm_div_arb.sv : divider clients, feedforward, sharing and reciprocal
// =============================================================================

module mrm_div_arb
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  cfg_t              i_cfg,
    input  logic              i_vinf_valid,
    input  vinf_t             i_vinf,
    input  logic              i_vin_uv,
    input  logic              i_itot_valid,
    input  itot_t             i_itot,
    input  logic   [N8_W-1:0] i_n8,
    output logic              o_ff_valid,
    output ff_t               o_ff,
    output logic              o_ff_stale,
    output logic              o_share_valid,
    output share_t            o_share,
    output logic              o_rv_valid,
    output rv_t               o_rv,
    output logic              o_rv_ok
);

  // ---------------------------------------------------------------------------
  // Operand formats
  // ---------------------------------------------------------------------------
  localparam int IPOS_W = ITOT_W - 1;
  localparam int SHARE_SHIFT = $clog2(WEIGHT_FULL);

  typedef logic [DIV_DVD_W-1:0] dvd_t;
  typedef logic [DIV_DVS_W-1:0] dvs_t;

  typedef enum logic [1:0] {
    RUN_FF    = 2'd0,
    RUN_SHARE = 2'd1,
    RUN_RV    = 2'd2
  } run_e;

  // Only VREF is read from the configuration
  logic cfg_unused;
  assign cfg_unused = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Pending requests
  // ---------------------------------------------------------------------------
  logic               ff_pend_r;
  vinf_t              ff_vinf_r;
  u16_t               ff_vref_r;
  logic               share_pend_r;
  logic  [IPOS_W-1:0] share_itot_r;
  logic  [  N8_W-1:0] share_n8_r;
  logic               rv_pend_r;
  logic               rv_sent_r;
  u16_t               rv_vref_r;
  logic               rv_have_r;
  u16_t               rv_have_vref_r;

  logic               div_busy;
  logic               div_done;
  logic               ff_ready;
  logic               issue_ff;
  logic               issue_share;
  logic               issue_rv;
  logic               rv_match;
  logic               rv_ok_r;
  logic               rv_request;
  logic               rv_finish;

  // A pending FF request is dropped, not deferred, while Vin is low
  assign ff_ready    = ff_pend_r && !i_vin_uv;
  assign issue_ff    = ff_ready && !div_busy;
  assign issue_share = share_pend_r && !ff_ready && !div_busy;
  assign issue_rv    = rv_pend_r && !rv_sent_r && !share_pend_r && !ff_ready && !div_busy;

  // A reciprocal is asked for whenever none is valid for the present VREF, and
  // stays pending until its result is accepted or discarded. The valid flag
  // follows one cycle later, together with the first use of a new RV.
  assign rv_match    = rv_have_r && (rv_have_vref_r == i_cfg.vref);
  assign rv_request  = !rv_pend_r && !rv_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_pend_r    <= 1'b0;
      share_pend_r <= 1'b0;
      rv_pend_r    <= 1'b0;
      rv_sent_r    <= 1'b0;
    end else begin
      if (i_vin_uv) begin
        ff_pend_r <= 1'b0;
      end else if (i_vinf_valid) begin
        ff_pend_r <= 1'b1;
      end else if (issue_ff) begin
        ff_pend_r <= 1'b0;
      end

      if (i_itot_valid && (i_n8 != '0)) begin
        share_pend_r <= 1'b1;
      end else if (issue_share) begin
        share_pend_r <= 1'b0;
      end

      if (rv_request) begin
        rv_pend_r <= 1'b1;
        rv_sent_r <= 1'b0;
      end else if (rv_finish) begin
        rv_pend_r <= 1'b0;
        rv_sent_r <= 1'b0;
      end else if (issue_rv) begin
        rv_sent_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vinf_valid && !i_vin_uv) begin
      ff_vinf_r <= i_vinf;
      ff_vref_r <= i_cfg.vref;
    end
    if (i_itot_valid && (i_n8 != '0)) begin
      share_itot_r <= i_itot[ITOT_W-1] ? '0 : i_itot[IPOS_W-1:0];
      share_n8_r   <= i_n8;
    end
    if (rv_request) begin
      rv_vref_r <= i_cfg.vref;
    end
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  dvd_t               div_dividend;
  dvs_t               div_divisor;
  logic [DIV_Q_W-1:0] div_quot;
  logic [DIV_Q_W-1:0] div_quot_rnd;
  dvs_t               div_rem;
  logic               div_zero;
  logic               div_overflow;

  always_comb begin
    if (issue_ff) begin
      div_dividend = dvd_t'({ff_vref_r, FF_DVD_SHIFT'(0)});
      div_divisor  = dvs_t'(ff_vinf_r);
    end else if (issue_share) begin
      div_dividend = dvd_t'({share_itot_r, SHARE_SHIFT'(0)});
      div_divisor  = dvs_t'(share_n8_r);
    end else begin
      div_dividend = RCP_DIVIDEND;
      div_divisor  = dvs_t'(rv_vref_r);
    end
  end

  mrm_div_srt4 #(
      .DVD_W(DIV_DVD_W),
      .DVS_W(DIV_DVS_W),
      .Q_W  (DIV_Q_W)
  ) u_srt4 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (issue_ff || issue_share || issue_rv),
      .i_dividend(div_dividend),
      .i_divisor (div_divisor),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_quot    (div_quot),
      .o_rem     (div_rem),
      .o_quot_rnd(div_quot_rnd),
      .o_div_zero(div_zero),
      .o_overflow(div_overflow)
  );

  // ---------------------------------------------------------------------------
  // Division in flight
  // ---------------------------------------------------------------------------
  run_e run_r;
  logic uv_seen_r;
  logic result_ok;
  logic accept_ff;
  logic accept_share;
  logic accept_rv;
  logic run_ff;

  // The done cycle counts as part of the division for the Vin check
  assign result_ok    = div_done && !div_zero && !div_overflow;
  assign run_ff       = (run_r == RUN_FF);
  assign accept_ff    = result_ok && run_ff && !uv_seen_r && !i_vin_uv;
  assign accept_share = result_ok && (run_r == RUN_SHARE);
  assign accept_rv    = result_ok && (run_r == RUN_RV);
  assign rv_finish    = div_done && (run_r == RUN_RV);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= RUN_FF;
      uv_seen_r <= 1'b0;
    end else begin
      if (issue_ff) begin
        run_r     <= RUN_FF;
        uv_seen_r <= 1'b0;
      end else begin
        if (issue_share) begin
          run_r <= RUN_SHARE;
        end else if (issue_rv) begin
          run_r <= RUN_RV;
        end
        uv_seen_r <= uv_seen_r || i_vin_uv;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic   ff_valid_r;
  ff_t    ff_r;
  logic   ff_stale_r;
  logic   share_valid_r;
  share_t share_r;
  logic   rv_valid_r;
  rv_t    rv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ff_valid_r    <= 1'b0;
      ff_r          <= '0;
      ff_stale_r    <= 1'b1;
      share_valid_r <= 1'b0;
      share_r       <= '0;
    end else begin
      ff_valid_r    <= accept_ff;
      share_valid_r <= accept_share;
      if (accept_ff) begin
        ff_r <= ff_t'(div_quot_rnd);
      end
      if (accept_share) begin
        share_r <= share_t'(div_quot_rnd);
      end
      if (i_vin_uv) begin
        ff_stale_r <= 1'b1;
      end else if (accept_ff) begin
        ff_stale_r <= 1'b0;
      end
    end
  end

  // Reciprocal and the VREF it was computed from
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rv_valid_r     <= 1'b0;
      rv_r           <= '0;
      rv_have_r      <= 1'b0;
      rv_have_vref_r <= '0;
      rv_ok_r        <= 1'b0;
    end else begin
      rv_valid_r <= accept_rv;
      rv_ok_r    <= rv_match;
      if (accept_rv) begin
        rv_r           <= rv_t'(div_quot_rnd);
        rv_have_r      <= 1'b1;
        rv_have_vref_r <= rv_vref_r;
      end
    end
  end

  assign o_ff_valid    = ff_valid_r;
  assign o_ff          = ff_r;
  assign o_ff_stale    = ff_stale_r;
  assign o_share_valid = share_valid_r;
  assign o_share       = share_r;
  assign o_rv_valid    = rv_valid_r;
  assign o_rv          = rv_r;
  assign o_rv_ok       = rv_ok_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((issue_ff || issue_share) && div_busy));
  a_one_client :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_ff, issue_share, issue_rv}
  ));
  a_rv_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_rv |-> !share_pend_r && (!ff_pend_r || i_vin_uv));
  a_rv_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rv_request |-> !rv_sent_r);
  a_rv_ok_vref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rv_ok |-> $past(rv_match));
  a_ff_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_share |-> !ff_pend_r || i_vin_uv);
  a_no_ff_in_uv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_ff |-> !i_vin_uv);
  a_share_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_share |-> (share_n8_r != '0));
  a_stale_after_uv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vin_uv |=> o_ff_stale && !o_ff_valid);
  a_valid_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ff_valid |-> !o_ff_stale);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ff_valid, o_share_valid, o_rv_valid}
  ));
  dvs_t divisor_r;

  always_ff @(posedge i_clk) begin
    if (issue_ff || issue_share || issue_rv) begin
      divisor_r <= div_divisor;
    end
  end

  a_result_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_ok |-> (div_rem < divisor_r) &&
      (div_quot_rnd == div_quot + DIV_Q_W'({div_rem, 1'b0} >= {1'b0, divisor_r})));
  a_share_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_done && (run_r == RUN_SHARE) |-> !div_zero && !div_overflow);
`endif

endmodule
