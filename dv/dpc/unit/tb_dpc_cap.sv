// =============================================================================
// tb_dpc_cap.sv : self-checking unit testbench of the power cap sequence
// =============================================================================

module tb_dpc_cap;

  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameter sets
  // ---------------------------------------------------------------------------
  localparam int NCFG = 2;
  localparam int CFG_NC[NCFG] = '{16, 4};
  localparam int CFG_UPDATES[NCFG] = '{3000, 1500};

  localparam longint unsigned SEED = 64'h4D52_4450_0000_0CA9;
  localparam int SHOW_MAX = 10;
  // Launch numbers at which a reset is applied in mid-sequence
  localparam int RESET_AT[2] = '{400, 1100};

  typedef longint unsigned u64_t;

  logic clk;

  initial clk = 1'b0;
  always #1 clk = !clk;

  int passed = 0;
  int failed = 0;
  int finished = 0;

  for (genvar g = 0; g < NCFG; g++) begin : g_cfg
    localparam int NC = CFG_NC[g];
    localparam int COUNT = CFG_UPDATES[g];

    logic                     rst_n;
    cap_cfg_t                 cfg;
    logic                     launch;
    logic                     launch_tlm;
    volt_t                    volt;
    curr_t                    curr;
    interval_t                interval;
    logic                     stale;
    logic                     busy;
    level_t          [NC-1:0] cap_level;
    logic            [  15:0] updates;
    power_t                   power;
    power_t                   avg_short;
    power_t                   avg_long;
    energy_t                  energy;
    demand_t                  cap_demand;
    demand_t                  pl1_demand;
    demand_t                  pl2_demand;
    demand_t                  icc_demand;
    demand_t                  dmax;
    logic                     pl1_set;
    logic                     pl2_set;
    logic                     icc_set;

    longint unsigned          rng;
    int                       cfg_pass;
    int                       cfg_fail;

    mrm_dpc_cap #(
        .NC(NC)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_cfg       (cfg),
        .i_launch    (launch),
        .i_launch_tlm(launch_tlm),
        .i_volt      (volt),
        .i_curr      (curr),
        .i_interval  (interval),
        .i_stale     (stale),
        .o_busy      (busy),
        .o_cap_level (cap_level),
        .o_updates   (updates),
        .o_power     (power),
        .o_avg_short (avg_short),
        .o_avg_long  (avg_long),
        .o_energy    (energy),
        .o_cap_demand(cap_demand),
        .o_pl1_demand(pl1_demand),
        .o_pl2_demand(pl2_demand),
        .o_icc_demand(icc_demand),
        .o_dmax      (dmax),
        .o_pl1_set   (pl1_set),
        .o_pl2_set   (pl2_set),
        .o_icc_set   (icc_set)
    );

    // Unit state that the ports do not show
    integ_t [1:0] dut_integ;
    avg_t         dut_avg_short;
    avg_t         dut_avg_long;

    assign dut_integ     = u_dut.integ_r;
    assign dut_avg_short = u_dut.avg_short_r;
    assign dut_avg_long  = u_dut.avg_long_r;

    // -------------------------------------------------------------------------
    // Random source
    // -------------------------------------------------------------------------
    // splitmix64, so that every simulator draws the same stimulus
    function automatic longint unsigned next_rand();
      longint unsigned z;
      rng = rng + 64'h9E37_79B9_7F4A_7C15;
      z   = rng;
      z   = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z   = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function automatic longint draw(input longint low, input longint high);
      return low + longint'(next_rand() % u64_t'(high - low + 1));
    endfunction

    function automatic bit chance(input int percent);
      return draw(0, 99) < percent;
    endfunction

    // Uniform over a random number of bits, so that small values are common
    function automatic longint draw_bits(input int width);
      return longint'(next_rand() & ((64'd1 << draw(0, width)) - 1));
    endfunction

    // -------------------------------------------------------------------------
    // Reference model
    // -------------------------------------------------------------------------
    // Written from the DPC Block Specification, sections 6.1 to 6.7. The
    // model uses plain integer arithmetic and a true divide for the split.
    longint unsigned m_energy;
    longint          m_avg     [ 2];  // short, long, 20 fraction bits
    longint          m_integ   [ 2];  // PL1, PL2
    longint          m_demand  [ 2];
    longint          m_icc;
    longint          m_cap;
    longint          m_dmax;
    longint          m_power;
    longint          m_updates;
    longint          m_level   [NC];

    // Results of the update in flight, and the cause pulses it raises
    longint unsigned p_energy;
    longint          p_avg     [ 2];
    longint          p_integ   [ 2];
    longint          p_demand  [ 2];
    longint          p_icc;
    longint          p_cap;
    longint          p_dmax;
    longint          p_power;
    longint          p_updates;
    longint          p_level   [NC];
    bit              p_set     [ 3];
    bit              e_set     [ 3];

    // Cases reached by the stimulus: PI holds, PL demands between the
    // bounds and at DMAX, current limiter active, split-only and stale updates
    localparam int NSTAT = 11;
    localparam string STAT_NAME[NSTAT] = '{
        "PI hold",
        "PI demand inside",
        "PI demand at DMAX",
        "ICC demand",
        "split-only",
        "strobe while stale",
        "cap at DMAX",
        "pre at DMAX, e > 0, Q0 below the top",
        "pre at 0, e < 0, Q0 above 0",
        "raw error at or past a clamp bound",
        "Q0 + ki * e at or one above the top"
    };
    int stat[NSTAT];

    function automatic longint clamp(input longint value, input longint low, input longint high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    function automatic longint min2(input longint a, input longint b);
      return (a < b) ? a : b;
    endfunction

    function automatic longint max2(input longint a, input longint b);
      return (a > b) ? a : b;
    endfunction

    task automatic model_reset();
      m_energy  = 0;
      m_icc     = 0;
      m_cap     = 0;
      m_dmax    = 0;
      m_power   = 0;
      m_updates = 0;
      for (int k = 0; k < 2; k++) begin
        m_avg[k]    = 0;
        m_integ[k]  = 0;
        m_demand[k] = 0;
      end
      for (int i = 0; i < NC; i++) begin
        m_level[i] = 0;
      end
      for (int k = 0; k < 3; k++) begin
        e_set[k] = 0;
      end
    endtask

    task automatic model_update(input bit tlm, input bit was_stale, input longint v,
                                input longint i_value, input longint span_cycles,
                                input cap_cfg_t c);
      longint n     [4];
      longint s     [4];
      longint b     [4];
      longint q     [4];
      longint r     [4];
      longint rank;
      longint dm;
      longint p;
      longint d;
      longint k;
      longint e;
      longint q0;
      longint prop;
      longint pre;
      longint q1;
      longint c0;
      longint limit;
      longint kp;
      longint ki;
      bit     en;
      bit     run;

      p_energy  = m_energy;
      p_power   = m_power;
      p_updates = m_updates;
      p_icc     = m_icc;
      for (int l = 0; l < 2; l++) begin
        p_avg[l]    = m_avg[l];
        p_integ[l]  = m_integ[l];
        p_demand[l] = m_demand[l];
      end
      for (int l = 0; l < 3; l++) begin
        p_set[l] = 0;
      end

      // Classes
      for (int cl = 0; cl < 4; cl++) begin
        n[cl] = 0;
      end
      for (int i = 0; i < NC; i++) begin
        n[c.class_map[i]]++;
      end
      dm = 0;
      for (int cl = 0; cl < 4; cl++) begin
        s[cl] = n[cl] * longint'(c.ceil[cl]);
        b[cl] = dm;
        dm    = dm + s[cl];
      end
      p_dmax = dm;

      // Power, energy and averages
      run = tlm && !was_stale;
      if (tlm) begin
        p         = (v * i_value) >> 11;
        p_power   = p;
        p_energy  = m_energy + u64_t'(p) * u64_t'(span_cycles);
        p_updates = (m_updates + 1) % 65536;
        for (int l = 0; l < 2; l++) begin
          k = (l == 0) ? longint'(c.k_short) : longint'(c.k_long);
          p_avg[l] = m_avg[l] + (((p << 20) - m_avg[l]) >>> k);
        end
      end

      // PI limiters, PL1 on the long average and PL2 on the short one
      if (run) begin
        for (int l = 0; l < 2; l++) begin
          en    = (l == 0) ? c.pl1_en : c.pl2_en;
          limit = (l == 0) ? longint'(c.pl1_limit) : longint'(c.pl2_limit);
          kp    = (l == 0) ? longint'(c.pl1_kp) : longint'(c.pl2_kp);
          ki    = (l == 0) ? longint'(c.pl1_ki) : longint'(c.pl2_ki);
          e     = clamp((p_avg[1-l] >> 20) - limit, -(64'sd1 << 17), (64'sd1 << 17) - 1);
          if ((p_avg[1-l] >> 20) - limit >= (64'sd1 << 17) - 1 ||
              (p_avg[1-l] >> 20) - limit <= -(64'sd1 << 17)) begin
            stat[9]++;
          end
          if (!en) begin
            p_integ[l]  = 0;
            p_demand[l] = 0;
          end else begin
            q0   = min2(m_integ[l], dm << 16);
            prop = (kp * e) >>> 12;
            pre  = (q0 >> 16) + prop;
            if (q0 + ki * e == (dm << 16) || q0 + ki * e == (dm << 16) + 1) stat[10]++;
            if (pre == dm && e > 0 && q0 < (dm << 16) && ki > 0) stat[7]++;
            if (pre == 0 && e < 0 && q0 > 0 && ki > 0) stat[8]++;
            if ((pre >= dm && e > 0) || (pre <= 0 && e < 0)) begin
              stat[0]++;
              q1 = q0;
            end else begin
              q1 = clamp(q0 + ki * e, 0, dm << 16);
            end
            p_integ[l]  = q1;
            p_demand[l] = clamp((q1 >> 16) + prop, 0, dm);
            if (p_demand[l] > 0 && p_demand[l] < dm) stat[1]++;
            if (p_demand[l] > 0 && p_demand[l] == dm) stat[2]++;
          end
          p_set[l] = (p_demand[l] > 0);
        end

        // Current limiter, the state first limited to the new DMAX
        if (!c.icc_en) begin
          p_icc = 0;
        end else begin
          c0 = min2(m_icc, dm);
          if (i_value > longint'(c.icc_limit)) begin
            p_icc = min2(c0 + longint'(c.icc_step), dm);
          end else if (i_value < longint'(c.icc_limit) - longint'(c.icc_hyst)) begin
            p_icc = max2(c0 - longint'(c.icc_step), 0);
          end else begin
            p_icc = c0;
          end
        end
        p_set[2] = (p_icc > 0);
        if (p_icc > 0) stat[3]++;
        d = max2(max2(p_demand[0], p_demand[1]), p_icc);
      end else begin
        d = min2(longint'(c.safe_demand), dm);
        if (!tlm) stat[4]++;
        else stat[5]++;
      end
      if (d > 0 && d == dm) stat[6]++;
      p_cap = d;

      // Class split, q or q + 1 per cluster in cluster order
      for (int cl = 0; cl < 4; cl++) begin
        q[cl] = 0;
        r[cl] = 0;
        if (n[cl] > 0) begin
          q[cl] = clamp(d - b[cl], 0, s[cl]) / n[cl];
          r[cl] = clamp(d - b[cl], 0, s[cl]) - q[cl] * n[cl];
        end
      end
      for (int i = 0; i < NC; i++) begin
        rank = 0;
        for (int j = 0; j < i; j++) begin
          if (c.class_map[j] == c.class_map[i]) rank++;
        end
        p_level[i] = q[c.class_map[i]] + ((rank < r[c.class_map[i]]) ? 1 : 0);
      end
    endtask

    task automatic model_commit();
      m_energy  = p_energy;
      m_power   = p_power;
      m_updates = p_updates;
      m_icc     = p_icc;
      m_cap     = p_cap;
      m_dmax    = p_dmax;
      for (int l = 0; l < 2; l++) begin
        m_avg[l]    = p_avg[l];
        m_integ[l]  = p_integ[l];
        m_demand[l] = p_demand[l];
      end
      for (int i = 0; i < NC; i++) begin
        m_level[i] = p_level[i];
      end
    endtask

    // -------------------------------------------------------------------------
    // Checking
    // -------------------------------------------------------------------------
    task automatic report(input string what);
      cfg_fail++;
      if (cfg_fail <= SHOW_MAX) begin
        $display("FAIL NC=%0d at %0t: %s", NC, $time, what);
      end
    endtask

    function automatic string outputs_differ();
      string text;
      text = "";
      if (longint'(power) != m_power) text = {text, $sformatf(" power %0d/%0d", power, m_power)};
      if (longint'(avg_short) != (m_avg[0] >> 20)) begin
        text = {text, $sformatf(" avg_short %0d/%0d", avg_short, m_avg[0] >> 20)};
      end
      if (longint'(avg_long) != (m_avg[1] >> 20)) begin
        text = {text, $sformatf(" avg_long %0d/%0d", avg_long, m_avg[1] >> 20)};
      end
      if (energy != m_energy) text = {text, $sformatf(" energy %0d/%0d", energy, m_energy)};
      if (longint'(updates) != m_updates) begin
        text = {text, $sformatf(" updates %0d/%0d", updates, m_updates)};
      end
      if (longint'(cap_demand) != m_cap) begin
        text = {text, $sformatf(" cap_demand %0d/%0d", cap_demand, m_cap)};
      end
      if (longint'(pl1_demand) != m_demand[0]) begin
        text = {text, $sformatf(" pl1_demand %0d/%0d", pl1_demand, m_demand[0])};
      end
      if (longint'(pl2_demand) != m_demand[1]) begin
        text = {text, $sformatf(" pl2_demand %0d/%0d", pl2_demand, m_demand[1])};
      end
      if (longint'(icc_demand) != m_icc) begin
        text = {text, $sformatf(" icc_demand %0d/%0d", icc_demand, m_icc)};
      end
      if (longint'(dmax) != m_dmax) text = {text, $sformatf(" dmax %0d/%0d", dmax, m_dmax)};
      for (int l = 0; l < 2; l++) begin
        if (longint'(dut_integ[l]) != m_integ[l]) begin
          text = {text, $sformatf(" integ[%0d] %0d/%0d", l, dut_integ[l], m_integ[l])};
        end
      end
      if (longint'(dut_avg_short) != m_avg[0]) begin
        text = {text, $sformatf(" avg_short_full %0d/%0d", dut_avg_short, m_avg[0])};
      end
      if (longint'(dut_avg_long) != m_avg[1]) begin
        text = {text, $sformatf(" avg_long_full %0d/%0d", dut_avg_long, m_avg[1])};
      end
      for (int i = 0; i < NC; i++) begin
        if (longint'(cap_level[i]) != m_level[i]) begin
          text = {text, $sformatf(" level[%0d] %0d/%0d", i, cap_level[i], m_level[i])};
        end
      end
      if ({pl1_set, pl2_set, icc_set} !== {e_set[0], e_set[1], e_set[2]}) begin
        text = {
          text,
          $sformatf(" set %b%b%b/%b%b%b", pl1_set, pl2_set, icc_set, e_set[0], e_set[1], e_set[2])
        };
      end
      return text;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    // A limit near the present average makes the error small enough for the
    // limiters to leave their bounds.
    function automatic power_t draw_limit(input longint average);
      case (draw(
          0, 3
      ))
        0: return power_t'(next_rand());
        1: return power_t'('1);
        default: return power_t'(clamp(average + draw(-4096, 4096), 0, (1 << POWER_W) - 1));
      endcase
    endfunction

    task automatic draw_cfg();
      cfg.pl1_en      = chance(85);
      cfg.pl2_en      = chance(85);
      cfg.icc_en      = chance(75);
      cfg.tlm_timeout = interval_t'(next_rand());
      cfg.safe_demand = demand_t'(chance(20) ? next_rand() : draw(0, 4096));
      cfg.k_short     = avg_k_t'(draw(0, AVG_K_MAX));
      cfg.k_long      = avg_k_t'(chance(70) ? draw(0, 6) : draw(0, AVG_K_MAX));
      cfg.pl1_limit   = draw_limit(m_avg[1] >> 20);
      cfg.pl2_limit   = draw_limit(m_avg[0] >> 20);
      cfg.pl1_kp      = gain_t'(chance(15) ? 0 : draw_bits(GAIN_W));
      cfg.pl1_ki      = gain_t'(draw_bits(GAIN_W));
      cfg.pl2_kp      = gain_t'(chance(15) ? 0 : draw_bits(GAIN_W));
      cfg.pl2_ki      = gain_t'(draw_bits(GAIN_W));
      cfg.icc_limit   = curr_t'(chance(20) ? '1 : next_rand());
      cfg.icc_hyst    = curr_t'(draw_bits(CURR_W));
      cfg.icc_step    = demand_t'(chance(10) ? next_rand() : draw_bits(9));
      for (int i = 0; i < NC_MAX; i++) begin
        cfg.class_map[i] = CLASS_W'(chance(60) ? draw(0, 1) : draw(0, 3));
      end
      for (int cl = 0; cl < NCLASS; cl++) begin
        case (draw(
            0, 5
        ))
          0: cfg.ceil[cl] = '0;
          1: cfg.ceil[cl] = level_t'(LEVEL_MAX);
          default: cfg.ceil[cl] = level_t'(draw(0, LEVEL_MAX));
        endcase
      end
    endtask

    task automatic draw_port();
      volt       = volt_t'(chance(80) ? draw(5000, 7000) : next_rand());
      curr       = curr_t'(chance(10) ? '1 : next_rand());
      interval   = interval_t'(chance(10) ? '1 : draw(1, 2000));
      stale      = chance(15);
      launch_tlm = chance(80);
    endtask

    // Sets one limiter's limit and gains so that the coming update meets an
    // edge of its arithmetic, from the average predicted by the model state:
    //   0  pre exactly at DMAX with e > 0, or at 0 with e < 0 (integrator hold)
    //   1  the raw error at or one past a clamp bound
    //   2  Q0 + ki * e at DMAX << 16 or one above, with no hold
    task automatic aim_boundary();
      int     l;
      int     mode;
      bit     up;
      longint dm;
      longint n         [4];
      longint average;
      longint power_new;
      longint k;
      longint q0;
      longint x;
      longint e;
      longint kp;
      longint ki;
      longint target;
      longint limit;

      l    = int'(draw(0, 1));
      mode = int'(draw(0, 2));
      up   = chance(50);
      for (int cl = 0; cl < 4; cl++) begin
        n[cl] = 0;
      end
      for (int i = 0; i < NC; i++) begin
        n[cfg.class_map[i]]++;
      end
      dm = 0;
      for (int cl = 0; cl < 4; cl++) begin
        dm = dm + n[cl] * longint'(cfg.ceil[cl]);
      end

      power_new = (longint'(volt) * longint'(curr)) >> 11;
      k = (l == 0) ? longint'(cfg.k_long) : longint'(cfg.k_short);
      average = m_avg[1-l];
      average = (average + (((power_new << 20) - average) >>> k)) >> 20;
      q0 = min2(m_integ[l], dm << 16);
      kp = (l == 0) ? longint'(cfg.pl1_kp) : longint'(cfg.pl2_kp);
      ki = (l == 0) ? longint'(cfg.pl1_ki) : longint'(cfg.pl2_ki);

      case (mode)
        0: begin
          x  = up ? dm - (q0 >> 16) : (q0 >> 16);
          e  = draw(1, 200);
          kp = up ? (x * 4096 + e - 1) / e : (x * 4096) / e;
          if (kp > 65535) return;
          if ((up && ((kp * e) >>> 12) != x) || (!up && ((-kp * e) >>> 12) != -x)) return;
          if (!up) e = -e;
        end
        1: begin
          e = up ? (64'sd1 << 17) - 1 + draw(0, 2) : -(64'sd1 << 17) + 1 - draw(0, 2);
        end
        default: begin
          if (q0 >= (dm << 16)) return;
          target = (dm << 16) - q0 + draw(0, 1);
          e = 0;
          for (longint d = max2(1, (target + 65534) / 65535); d < 64 + target / 65535; d++) begin
            if (e == 0 && target % d == 0) e = d;
          end
          if (e == 0 || e >= (64'sd1 << 17)) return;
          kp = 0;
          ki = target / e;
        end
      endcase

      limit = average - e;
      if (limit < 0 || limit >= (1 << POWER_W)) return;
      if (l == 0) begin
        cfg.pl1_en    = 1'b1;
        cfg.pl1_limit = power_t'(limit);
        cfg.pl1_kp    = gain_t'(kp);
        cfg.pl1_ki    = gain_t'(ki);
      end else begin
        cfg.pl2_en    = 1'b1;
        cfg.pl2_limit = power_t'(limit);
        cfg.pl2_kp    = gain_t'(kp);
        cfg.pl2_ki    = gain_t'(ki);
      end
    endtask

    // -------------------------------------------------------------------------
    // Sequence of updates
    // -------------------------------------------------------------------------
    // Every cycle the outputs are compared with the model. They may change
    // only at a commit edge, SEQ_LEN edges after the launch edge.
    task automatic run_updates();
      int    launches;
      int    cycle;
      int    launch_at;
      bit    pending;
      int    reset_at;
      int    reset_left;
      string text;

      launches   = 0;
      cycle      = 0;
      launch_at  = -1;
      pending    = 0;
      reset_at   = -1;
      reset_left = 0;
      while (launches < COUNT || pending) begin
        @(negedge clk);
        cycle++;

        // Cause pulses in the commit cycle, results from the cycle after it
        if (pending && cycle == launch_at + SEQ_LEN + 1) begin
          model_commit();
          pending = 0;
        end
        for (int l = 0; l < 3; l++) begin
          e_set[l] = pending && (cycle == launch_at + SEQ_LEN) && p_set[l];
        end

        text = outputs_differ();
        if (busy !== (pending && cycle > launch_at)) begin
          text = {text, $sformatf(" busy %b", busy)};
        end
        if (text != "") begin
          report(text);
        end else if (cycle == launch_at + SEQ_LEN + 1) begin
          cfg_pass++;
        end

        // Reset in mid-sequence, then a launch in its first free cycle
        if (reset_left > 0) begin
          reset_left--;
          rst_n = (reset_left == 0);
        end
        if (cycle == reset_at) begin
          rst_n      = 1'b0;
          reset_left = 3;
          pending    = 0;
          launch_at  = -1;
          model_reset();
        end

        if (chance(2)) begin
          draw_cfg();
        end
        draw_port();
        launch = !pending && rst_n && (launches < COUNT) && chance(35);
        if (launch) begin
          if (launch_tlm && !stale && chance(30)) begin
            aim_boundary();
          end
          model_update(launch_tlm, stale, longint'(volt), longint'(curr), longint'(interval), cfg);
          pending   = 1;
          launch_at = cycle;
          launches++;
          if (launches == RESET_AT[0] || launches == RESET_AT[1]) begin
            reset_at = cycle + int'(draw(1, SEQ_LEN));
          end
        end
      end
      launch = 1'b0;
    endtask

    initial begin
      int list_seed;
      if (!$value$plusargs("SEED=%d", list_seed)) list_seed = 1;
      rng      = SEED + 64'(g) + (64'(list_seed - 1) << 32);
      cfg_pass = 0;
      cfg_fail = 0;
      for (int k = 0; k < NSTAT; k++) begin
        stat[k] = 0;
      end
      rst_n  = 1'b0;
      launch = 1'b0;
      cfg    = '0;
      draw_cfg();
      draw_port();
      model_reset();
      repeat (4) @(negedge clk);
      rst_n = 1'b1;

      run_updates();

      for (int k = 0; k < NSTAT; k++) begin
        $display("cap sequence NC=%0d: %0d updates with %s", NC, stat[k], STAT_NAME[k]);
        if (stat[k] == 0) begin
          report($sformatf("the stimulus reached no update with %s", STAT_NAME[k]));
        end
      end
      $display("cap sequence NC=%0d: %0d commits passed, %0d failed", NC, cfg_pass, cfg_fail);
      passed += cfg_pass;
      failed += cfg_fail;
      finished++;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  initial begin
    wait (finished == NCFG);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
