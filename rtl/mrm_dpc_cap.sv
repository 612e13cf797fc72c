// =============================================================================
// mrm_dpc_cap.sv : power cap update sequence and class split
// =============================================================================

module mrm_dpc_cap
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = NC_MAX
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  cap_cfg_t           i_cfg,
    input  logic               i_launch,
    input  logic               i_launch_tlm,
    input  volt_t              i_volt,
    input  curr_t              i_curr,
    input  interval_t          i_interval,
    input  logic               i_stale,
    output logic               o_busy,
    output level_t    [NC-1:0] o_cap_level,
    output logic      [  15:0] o_updates,
    output power_t             o_power,
    output power_t             o_avg_short,
    output power_t             o_avg_long,
    output energy_t            o_energy,
    output demand_t            o_cap_demand,
    output demand_t            o_pl1_demand,
    output demand_t            o_pl2_demand,
    output demand_t            o_icc_demand,
    output demand_t            o_dmax,
    output logic               o_pl1_set,
    output logic               o_pl2_set,
    output logic               o_icc_set
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int STEP_W = $clog2(SEQ_LEN + 1);
  localparam int RANK_W = CL_CNT_W - 1;
  localparam int SPAN_W = DEMAND_W + 1;
  localparam int DIFF_W = AVG_W + 1;
  localparam int INC_W = POWER_W + INTERVAL_W;
  localparam int HALF_W = ENERGY_W / 2;
  localparam int ERR_RAW_W = POWER_W + 1;
  localparam int PROD_W = GAIN_W + ERR_W;
  localparam int PROP_W = PROD_W - KP_SHIFT;
  localparam int PRE_W = PROP_W + 1;
  localparam int ISUM_W = PROD_W + 1;
  localparam int ICC_W = DEMAND_W + 2;
  localparam int NLIM = 2;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [CL_CNT_W-1:0] count_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [INC_W-1:0] inc_t;
  typedef logic signed [ERR_RAW_W-1:0] err_raw_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [ISUM_W-1:0] isum_t;
  typedef logic signed [ICC_W-1:0] icc_t;

  localparam err_t ERR_MAX = err_t'((1 << (ERR_W - 1)) - 1);
  localparam err_t ERR_MIN = err_t'(-(1 << (ERR_W - 1)));

  // ---------------------------------------------------------------------------
  // Schedule, step of the cycle in which each action is registered
  // ---------------------------------------------------------------------------
  // A limiter's steps are those of PL1 plus LIM_STRIDE times its index, and a
  // class's split steps those of class 0 plus its index.
  localparam step_t ST_COUNT = 1;
  localparam step_t ST_SPAN = 2;
  localparam step_t ST_POWER = 3;
  localparam step_t ST_SHIFT = 4;
  localparam step_t ST_AVG = 5;
  localparam step_t ST_ENERGY_HI = 6;
  localparam step_t ST_ICC_STEP = 5;
  localparam step_t ST_ICC_CLAMP = 6;
  localparam step_t ST_ERR = 6;
  localparam step_t ST_KP = 7;
  localparam step_t ST_KI = 8;
  localparam step_t ST_PROP = 9;
  localparam step_t ST_PRE = 10;
  localparam step_t ST_ISUM = 11;
  localparam step_t ST_INTEG = 12;
  localparam step_t ST_DSUM = 13;
  localparam step_t ST_DEMAND = 14;
  localparam int LIM_STRIDE = 2;
  localparam step_t ST_KP2 = ST_KP + step_t'(LIM_STRIDE);
  localparam step_t ST_KI2 = ST_KI + step_t'(LIM_STRIDE);
  localparam step_t ST_CAP = 17;
  localparam step_t ST_SHARE = 18;
  localparam step_t ST_RECIP = 19;
  localparam step_t ST_RECIP_LAST = ST_RECIP + step_t'(NCLASS - 1);
  localparam step_t ST_QUOT = 21;
  localparam step_t ST_REM = 22;
  localparam step_t ST_FIX = 23;
  localparam step_t ST_LEVEL = 27;
  localparam step_t ST_COMMIT = step_t'(SEQ_LEN);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  step_t step_r;
  logic  commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (i_launch && (step_r == '0)) begin
      step_r <= step_t'(1);
    end else if (step_r == ST_COMMIT) begin
      step_r <= '0;
    end else if (step_r != '0) begin
      step_r <= step_r + step_t'(1);
    end
  end

  assign o_busy = (step_r != '0);
  assign commit = (step_r == ST_COMMIT);

  // ---------------------------------------------------------------------------
  // Operand copy at launch
  // ---------------------------------------------------------------------------
  logic                                tlm_r;
  logic                                run_r;
  volt_t                               volt_r;
  curr_t                               curr_r;
  interval_t                           interval_r;
  logic                                pl1_en_r;
  logic                                pl2_en_r;
  logic                                icc_en_r;
  demand_t                             safe_demand_r;
  avg_k_t                              k_short_r;
  avg_k_t                              k_long_r;
  power_t                              pl1_limit_r;
  gain_t                               pl1_kp_r;
  gain_t                               pl1_ki_r;
  power_t                              pl2_limit_r;
  gain_t                               pl2_kp_r;
  gain_t                               pl2_ki_r;
  curr_t                               icc_limit_r;
  curr_t                               icc_hyst_r;
  demand_t                             icc_step_r;
  logic      [    NC-1:0][CLASS_W-1:0] class_r;
  level_t    [NCLASS-1:0]              ceil_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlm_r <= 1'b0;
      run_r <= 1'b0;
    end else if (i_launch && !o_busy) begin
      tlm_r <= i_launch_tlm;
      run_r <= i_launch_tlm && !i_stale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch && !o_busy) begin
      volt_r        <= i_volt;
      curr_r        <= i_curr;
      interval_r    <= i_interval;
      pl1_en_r      <= i_cfg.pl1_en;
      pl2_en_r      <= i_cfg.pl2_en;
      icc_en_r      <= i_cfg.icc_en;
      safe_demand_r <= i_cfg.safe_demand;
      k_short_r     <= i_cfg.k_short;
      k_long_r      <= i_cfg.k_long;
      pl1_limit_r   <= i_cfg.pl1_limit;
      pl1_kp_r      <= i_cfg.pl1_kp;
      pl1_ki_r      <= i_cfg.pl1_ki;
      pl2_limit_r   <= i_cfg.pl2_limit;
      pl2_kp_r      <= i_cfg.pl2_kp;
      pl2_ki_r      <= i_cfg.pl2_ki;
      icc_limit_r   <= i_cfg.icc_limit;
      icc_hyst_r    <= i_cfg.icc_hyst;
      icc_step_r    <= i_cfg.icc_step;
      class_r       <= i_cfg.class_map[NC-1:0];
      ceil_r        <= i_cfg.ceil;
    end
  end

  // ---------------------------------------------------------------------------
  // Class counts, ranks, spans and DMAX
  // ---------------------------------------------------------------------------
  count_t  [NCLASS-1:0] count_nxt;
  rank_t   [    NC-1:0] rank_nxt;
  count_t  [NCLASS-1:0] count_r;
  rank_t   [    NC-1:0] rank_r;
  span_t   [NCLASS-1:0] span_r;
  span_t   [NCLASS-1:0] base_r;
  span_t   [NCLASS-1:0] base_nxt;
  demand_t              dmax_r;

  always_comb begin
    count_nxt = '0;
    rank_nxt  = '0;
    for (int i = 0; i < NC; i++) begin
      for (int j = 0; j < i; j++) begin
        if (class_r[j] == class_r[i]) begin
          rank_nxt[i] = rank_nxt[i] + rank_t'(1);
        end
      end
      count_nxt[class_r[i]] = count_nxt[class_r[i]] + count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == ST_COUNT) begin
      count_r <= count_nxt;
      rank_r  <= rank_nxt;
    end
    if (step_r == ST_SPAN) begin
      for (int c = 0; c < NCLASS; c++) begin
        span_r[c] <= span_t'(count_r[c]) * span_t'(ceil_r[c]);
      end
    end
    if (step_r == ST_POWER) begin
      base_r <= base_nxt;
      dmax_r <= demand_t'(base_nxt[NCLASS-1] + span_r[NCLASS-1]);
    end
  end

  always_comb begin
    span_t running;
    running = '0;
    for (int c = 0; c < NCLASS; c++) begin
      base_nxt[c] = running;
      running     = running + span_r[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  logic                  mul_valid;
  mul_a_t                mul_a;
  mul_b_t                mul_b;
  logic                  mul_p_valid;
  mul_p_t                mul_p;
  err_t    [   NLIM-1:0] err_r;
  demand_t [ NCLASS-1:0] share_r;
  logic    [CLASS_W-1:0] recip_class;

  assign recip_class = CLASS_W'(step_r - ST_RECIP);

  always_comb begin
    mul_valid = 1'b1;
    mul_a     = '0;
    mul_b     = '0;
    case (step_r) inside
      ST_COUNT: begin
        mul_a = mul_a_t'(volt_r);
        mul_b = mul_b_t'(curr_r);
      end
      ST_POWER: begin
        mul_a = mul_a_t'(mul_p[POWER_SHIFT+:POWER_W]);
        mul_b = mul_b_t'(interval_r);
      end
      ST_KP: begin
        mul_a = mul_a_t'(pl1_kp_r);
        mul_b = mul_b_t'(err_r[0]);
      end
      ST_KI: begin
        mul_a = mul_a_t'(pl1_ki_r);
        mul_b = mul_b_t'(err_r[0]);
      end
      ST_KP2: begin
        mul_a = mul_a_t'(pl2_kp_r);
        mul_b = mul_b_t'(err_r[1]);
      end
      ST_KI2: begin
        mul_a = mul_a_t'(pl2_ki_r);
        mul_b = mul_b_t'(err_r[1]);
      end
      [ST_RECIP : ST_RECIP_LAST]: begin
        mul_a = mul_a_t'(share_r[recip_class]);
        mul_b = mul_b_t'(class_recip(count_r[recip_class]));
      end
      default: begin
        mul_valid = 1'b0;
      end
    endcase
  end

  mrm_dpc_mult u_mult (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_valid(mul_p_valid),
      .o_p    (mul_p)
  );

  // The telemetry timeout is read by the telemetry unit, class map fields
  // above NC belong to no cluster, and no product of the sequence reaches the
  // top bits of the multiplier.
  logic unused_bits;

  assign unused_bits = ^{i_cfg.tlm_timeout, i_cfg.class_map, mul_p[MUL_P_W-1:INC_W]};

  // ---------------------------------------------------------------------------
  // Power, energy and averages
  // ---------------------------------------------------------------------------
  power_t               power_new_r;
  avg_t                 avg_short_r;
  avg_t                 avg_long_r;
  diff_t                diff_short_r;
  diff_t                diff_long_r;
  avg_t                 avg_short_new_r;
  avg_t                 avg_long_new_r;
  energy_t              energy_r;
  energy_t              energy_new_r;
  logic                 energy_carry_r;
  logic    [HALF_W-1:0] inc_high_r;
  inc_t                 inc;
  avg_t                 power_avg;
  logic    [  HALF_W:0] low_sum;

  assign power_avg = avg_t'(mul_p[POWER_SHIFT+:POWER_W]) << AVG_F;
  assign inc       = mul_p[INC_W-1:0];

  // The energy add is split at bit 32 over two steps, so that no carry chain
  // is longer than 33 bits.
  assign low_sum   = {1'b0, energy_r[HALF_W-1:0]} + {1'b0, inc[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (step_r == ST_POWER) begin
      power_new_r  <= mul_p[POWER_SHIFT+:POWER_W];
      diff_short_r <= diff_t'(power_avg) - diff_t'(avg_short_r);
      diff_long_r  <= diff_t'(power_avg) - diff_t'(avg_long_r);
    end
    if (step_r == ST_SHIFT) begin
      diff_short_r <= diff_short_r >>> k_short_r;
      diff_long_r  <= diff_long_r >>> k_long_r;
    end
    if (step_r == ST_AVG) begin
      avg_short_new_r          <= avg_t'(diff_t'(avg_short_r) + diff_short_r);
      avg_long_new_r           <= avg_t'(diff_t'(avg_long_r) + diff_long_r);
      energy_new_r[HALF_W-1:0] <= low_sum[HALF_W-1:0];
      energy_carry_r           <= low_sum[HALF_W];
      inc_high_r               <= HALF_W'(inc[INC_W-1:HALF_W]);
    end
    if (step_r == ST_ENERGY_HI) begin
      energy_new_r[ENERGY_W-1:HALF_W] <=
          energy_r[ENERGY_W-1:HALF_W] + inc_high_r + HALF_W'(energy_carry_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Limiter errors
  // ---------------------------------------------------------------------------
  power_t   [NLIM-1:0] avg_read;
  power_t   [NLIM-1:0] limit;
  err_raw_t [NLIM-1:0] err_raw;

  assign avg_read[0] = avg_long_new_r[AVG_F+:POWER_W];
  assign avg_read[1] = avg_short_new_r[AVG_F+:POWER_W];
  assign limit[0]    = pl1_limit_r;
  assign limit[1]    = pl2_limit_r;

  for (genvar l = 0; l < NLIM; l++) begin : g_err
    assign err_raw[l] = err_raw_t'({1'b0, avg_read[l]}) - err_raw_t'({1'b0, limit[l]});

    always_ff @(posedge i_clk) begin
      if (step_r == ST_ERR) begin
        if (err_raw[l] > err_raw_t'(ERR_MAX)) begin
          err_r[l] <= ERR_MAX;
        end else if (err_raw[l] < err_raw_t'(ERR_MIN)) begin
          err_r[l] <= ERR_MIN;
        end else begin
          err_r[l] <= err_t'(err_raw[l]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PI limiters
  // ---------------------------------------------------------------------------
  integ_t  [NLIM-1:0] integ_r;
  integ_t  [NLIM-1:0] integ0_r;
  integ_t  [NLIM-1:0] integ_new_r;
  demand_t [NLIM-1:0] demand_new_r;
  logic    [NLIM-1:0] lim_en;
  integ_t             integ_max;

  assign lim_en[0] = pl1_en_r;
  assign lim_en[1] = pl2_en_r;
  assign integ_max = {dmax_r, PI_F'(0)};

  for (genvar l = 0; l < NLIM; l++) begin : g_pi
    localparam step_t OFFSET = step_t'(LIM_STRIDE * l);

    prop_t prop_r;
    prod_t ki_err_r;
    pre_t  pre_r;
    isum_t isum_r;
    logic  hold_r;
    pre_t  dsum_r;

    always_ff @(posedge i_clk) begin
      if (step_r == ST_SHIFT) begin
        integ0_r[l] <= (integ_r[l] > integ_max) ? integ_max : integ_r[l];
      end
      if (step_r == ST_PROP + OFFSET) begin
        prop_r <= prop_t'(mul_p[KP_SHIFT+:PROP_W]);
      end
      if (step_r == ST_PRE + OFFSET) begin
        ki_err_r <= prod_t'(mul_p[PROD_W-1:0]);
        pre_r    <= pre_t'({1'b0, integ0_r[l][PI_F+:DEMAND_W]}) + pre_t'(prop_r);
      end
      if (step_r == ST_ISUM + OFFSET) begin
        isum_r <= isum_t'({1'b0, integ0_r[l]}) + isum_t'(ki_err_r);
        hold_r <= ((pre_r >= pre_t'({1'b0, dmax_r})) && (err_r[l] > 0)) ||
            ((pre_r <= 0) && (err_r[l] < 0));
      end
      if (step_r == ST_INTEG + OFFSET) begin
        if (!lim_en[l]) begin
          integ_new_r[l] <= '0;
        end else if (hold_r) begin
          integ_new_r[l] <= integ0_r[l];
        end else if (isum_r < 0) begin
          integ_new_r[l] <= '0;
        end else if (isum_r > isum_t'({1'b0, integ_max})) begin
          integ_new_r[l] <= integ_max;
        end else begin
          integ_new_r[l] <= integ_t'(isum_r);
        end
      end
      if (step_r == ST_DSUM + OFFSET) begin
        dsum_r <= pre_t'({1'b0, integ_new_r[l][PI_F+:DEMAND_W]}) + pre_t'(prop_r);
      end
      if (step_r == ST_DEMAND + OFFSET) begin
        if (!lim_en[l] || (dsum_r < 0)) begin
          demand_new_r[l] <= '0;
        end else if (dsum_r > pre_t'({1'b0, dmax_r})) begin
          demand_new_r[l] <= dmax_r;
        end else begin
          demand_new_r[l] <= demand_t'(dsum_r);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Current limiter
  // ---------------------------------------------------------------------------
  demand_t icc_r;
  demand_t icc0_r;
  icc_t    icc_sum_r;
  demand_t icc_new_r;
  logic    icc_up;
  logic    icc_down;

  assign icc_up = (curr_r > icc_limit_r);
  assign icc_down = (signed'({1'b0, curr_r}) <
                     signed'({1'b0, icc_limit_r}) - signed'({1'b0, icc_hyst_r}));

  always_ff @(posedge i_clk) begin
    if (step_r == ST_SHIFT) begin
      icc0_r <= (icc_r > dmax_r) ? dmax_r : icc_r;
    end
    if (step_r == ST_ICC_STEP) begin
      if (icc_up) begin
        icc_sum_r <= icc_t'({1'b0, icc0_r}) + icc_t'({1'b0, icc_step_r});
      end else if (icc_down) begin
        icc_sum_r <= icc_t'({1'b0, icc0_r}) - icc_t'({1'b0, icc_step_r});
      end else begin
        icc_sum_r <= icc_t'({1'b0, icc0_r});
      end
    end
    if (step_r == ST_ICC_CLAMP) begin
      if (!icc_en_r || (icc_sum_r < 0)) begin
        icc_new_r <= '0;
      end else if (icc_sum_r > icc_t'({1'b0, dmax_r})) begin
        icc_new_r <= dmax_r;
      end else begin
        icc_new_r <= demand_t'(icc_sum_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cap demand and class shares
  // ---------------------------------------------------------------------------
  demand_t cap_new_r;
  demand_t limiter_max;
  demand_t safe_limited;

  always_comb begin
    limiter_max = demand_new_r[0];
    if (demand_new_r[1] > limiter_max) begin
      limiter_max = demand_new_r[1];
    end
    if (icc_new_r > limiter_max) begin
      limiter_max = icc_new_r;
    end
  end

  assign safe_limited = (safe_demand_r > dmax_r) ? dmax_r : safe_demand_r;

  always_ff @(posedge i_clk) begin
    if (step_r == ST_CAP) begin
      cap_new_r <= run_r ? limiter_max : safe_limited;
    end
  end

  for (genvar c = 0; c < NCLASS; c++) begin : g_share
    icc_t above;

    assign above = icc_t'({1'b0, cap_new_r}) - icc_t'(base_r[c]);

    always_ff @(posedge i_clk) begin
      if (step_r == ST_SHARE) begin
        if (above < 0) begin
          share_r[c] <= '0;
        end else if (above > icc_t'(span_r[c])) begin
          share_r[c] <= demand_t'(span_r[c]);
        end else begin
          share_r[c] <= demand_t'(above);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Class split, q and q + 1
  // ---------------------------------------------------------------------------
  // The reciprocal estimate is low by at most one, so one compare of the
  // remainder with n corrects it.
  demand_t [NCLASS-1:0] quot_r;
  span_t   [NCLASS-1:0] rem_r;

  for (genvar c = 0; c < NCLASS; c++) begin : g_split
    span_t quot_count_r;

    always_ff @(posedge i_clk) begin
      if (step_r == ST_QUOT + step_t'(c)) begin
        quot_r[c]    <= mul_p[RECIP_SHIFT+:DEMAND_W];
        quot_count_r <= span_t'(mul_p[RECIP_SHIFT+:DEMAND_W]) * span_t'(count_r[c]);
      end
      if (step_r == ST_REM + step_t'(c)) begin
        rem_r[c] <= span_t'(share_r[c]) - quot_count_r;
      end
      if (step_r == ST_FIX + step_t'(c)) begin
        if ((count_r[c] != '0) && (rem_r[c] >= span_t'(count_r[c]))) begin
          quot_r[c] <= quot_r[c] + demand_t'(1);
          rem_r[c]  <= rem_r[c] - span_t'(count_r[c]);
        end
      end
    end
  end

  level_t [NC-1:0] level_new_r;

  always_ff @(posedge i_clk) begin
    if (step_r == ST_LEVEL) begin
      for (int i = 0; i < NC; i++) begin
        level_new_r[i] <= level_t'(quot_r[class_r[i]]) +
            level_t'(span_t'(rank_r[i]) < rem_r[class_r[i]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  level_t  [  NC-1:0] cap_level_r;
  logic    [    15:0] updates_r;
  power_t             power_r;
  demand_t            cap_demand_r;
  demand_t [NLIM-1:0] demand_r;
  demand_t            dmax_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_level_r  <= '0;
      updates_r    <= '0;
      power_r      <= '0;
      avg_short_r  <= '0;
      avg_long_r   <= '0;
      energy_r     <= '0;
      cap_demand_r <= '0;
      demand_r     <= '0;
      integ_r      <= '0;
      icc_r        <= '0;
      dmax_out_r   <= '0;
    end else if (commit) begin
      cap_level_r  <= level_new_r;
      cap_demand_r <= cap_new_r;
      dmax_out_r   <= dmax_r;
      if (tlm_r) begin
        updates_r   <= updates_r + 16'd1;
        power_r     <= power_new_r;
        avg_short_r <= avg_short_new_r;
        avg_long_r  <= avg_long_new_r;
        energy_r    <= energy_new_r;
      end
      if (run_r) begin
        demand_r <= demand_new_r;
        integ_r  <= integ_new_r;
        icc_r    <= icc_new_r;
      end
    end
  end

  assign o_cap_level  = cap_level_r;
  assign o_updates    = updates_r;
  assign o_power      = power_r;
  assign o_avg_short  = avg_short_r[AVG_F+:POWER_W];
  assign o_avg_long   = avg_long_r[AVG_F+:POWER_W];
  assign o_energy     = energy_r;
  assign o_cap_demand = cap_demand_r;
  assign o_pl1_demand = demand_r[0];
  assign o_pl2_demand = demand_r[1];
  assign o_icc_demand = icc_r;
  assign o_dmax       = dmax_out_r;

  // Cause pulses in the commit cycle, so that a cause latches at the commit edge
  assign o_pl1_set    = commit && run_r && (demand_new_r[0] != '0);
  assign o_pl2_set    = commit && run_r && (demand_new_r[1] != '0);
  assign o_icc_set    = commit && run_r && (icc_new_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [DEMAND_W+4:0] level_sum;
  logic                levels_in_ceil;

  always_comb begin
    level_sum      = '0;
    levels_in_ceil = 1'b1;
    for (int i = 0; i < NC; i++) begin
      level_sum = level_sum + (DEMAND_W + 5)'(level_new_r[i]);
      if (level_new_r[i] > ceil_r[class_r[i]]) begin
        levels_in_ceil = 1'b0;
      end
    end
  end

  a_busy_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |=> o_busy [* SEQ_LEN] ##1 !o_busy);
  a_no_launch_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> !o_busy);
  a_product_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step_r == ST_POWER) || (step_r == ST_AVG) |-> mul_p_valid);
  a_ceil_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy |-> (ceil_r[0] <= level_t'(LEVEL_MAX)) && (ceil_r[1] <= level_t'(LEVEL_MAX)) &&
      (ceil_r[2] <= level_t'(LEVEL_MAX)) && (ceil_r[3] <= level_t'(LEVEL_MAX)));
  a_cap_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> cap_new_r <= dmax_r);
  a_demands_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && run_r |-> (demand_new_r[0] <= dmax_r) && (demand_new_r[1] <= dmax_r) &&
      (icc_new_r <= dmax_r));
  a_integ_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && run_r |-> (integ_new_r[0] <= integ_max) && (integ_new_r[1] <= integ_max));
  a_levels_in_ceil :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> levels_in_ceil);
  a_levels_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> level_sum == (DEMAND_W + 5)'(cap_new_r));
  a_split_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == ST_LEVEL |-> (rem_r[0] < span_t'(count_r[0]) || count_r[0] == '0) &&
      (rem_r[1] < span_t'(count_r[1]) || count_r[1] == '0) &&
      (rem_r[2] < span_t'(count_r[2]) || count_r[2] == '0) &&
      (rem_r[3] < span_t'(count_r[3]) || count_r[3] == '0));
`endif

endmodule
