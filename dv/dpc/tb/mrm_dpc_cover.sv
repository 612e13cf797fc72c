// =============================================================================
// mrm_dpc_cover.sv : DPC test-plan cover points on ports and model
// =============================================================================

module mrm_dpc_cover
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_dpi_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_axil_awvalid,
    input logic            o_axil_awready,
    input addr_t           i_axil_awaddr,
    input logic            o_axil_bvalid,
    input logic            i_axil_bready,
    input logic   [   1:0] o_axil_bresp,
    input logic            i_axil_arvalid,
    input logic            o_axil_arready,
    input addr_t           i_axil_araddr,
    input logic            o_axil_rvalid,
    input logic            i_axil_rready,
    input data_t           o_axil_rdata,
    input logic   [   1:0] o_axil_rresp,
    input level_t [NC-1:0] o_level
);

  localparam int SEV_LEVELS = 4;
  localparam int MIN_NONE = 511;

  // The events are found at the falling edge, after the model checker has
  // stepped the model at the rising edge, and are covered at the next rising
  // edge. The model runs two edges behind the ports. Every event starts at 0,
  // because the first rising edge comes before the first falling edge and
  // the runs randomize the initial values.
  function automatic longint peek(input peek_e item, input int index = 0);
    return dpc_ref_peek(int'(item), index);
  endfunction

  function automatic longint peek_reg(input addr_t addr);
    return dpc_ref_peek(int'(PEEK_REG), int'(addr));
  endfunction

  function automatic bit is_read_only(input addr_t addr);
    return addr == DA_ID || addr == DA_STATUS || (addr >= DA_UPDATES && addr != DA_PEAK_CURR);
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  bit     [SEV_LEVELS-1:0] cluster_sev_seen = '0;
  bit                      sensor_stale_rose = 0;
  bit                      sensor_stale_recovered = 0;
  bit                      stale_severity_used = 0;
  bit                      sensor_ignored = 0;

  bit                      slverr_read_only = 0;
  bit                      slverr_range = 0;
  bit                      slverr_order = 0;
  bit                      decerr_write = 0;
  bit                      peak_curr_cleared = 0;
  bit                      sns_stat_read = 0;
  bit                      energy_read_across_carry = 0;
  bit                      blocked_read = 0;

  cause_t                  cause_set = '0;
  cause_t                  cause_cleared = '0;

  bit                      held_strobe_launched = 0;
  bit                      tlm_stale_recovered = 0;
  bit                      split_only_update = 0;
  bit                      safe_demand_used = 0;
  bit                      pl1_largest = 0;
  bit                      pl2_largest = 0;
  bit                      icc_largest = 0;
  bit                      integrator_held = 0;
  bit                      class_of_one = 0;
  bit                      class_of_all = 0;
  bit                      empty_class_passed = 0;
  bit                      split_remainder = 0;
  bit                      class_map_adopted = 0;
  bit                      ceiling_adopted = 0;
  bit                      write_during_update = 0;

  bit                      drain_reenabled = 0;
  bit                      drain_ended = 0;
  bit                      droop_in_drain = 0;
  bit                      alert_enabled = 0;
  bit                      alert_disabled = 0;
  bit                      attack_in_hold = 0;
  bit                      release_to_target = 0;
  bit                      floor_wins = 0;
  bit                      reset_while_throttled = 0;

  // ---------------------------------------------------------------------------
  // Sampled history
  // ---------------------------------------------------------------------------
  bit                      reset_done_prev = 0;
  bit                      rst_n_prev = 0;
  int                      state_prev = 0;
  cause_t                  cause_prev = '0;
  bit     [        NS-1:0] stale_prev = '0;
  longint                  stale_timeout_prev = 0;
  bit                      tlm_stale_prev = 0;
  longint                  peak_curr_prev = 0;
  longint                  launches_prev = 0;
  bit                      hold_full_prev = 0;
  int                      level_prev                   [    NC];
  int                      target_prev                  [    NC];
  int                      hold_count_prev              [    NC];
  bit                      hold_step_prev               [    NC];
  int                      release_step_prev = 0;
  longint                  integ_prev                   [     2];
  bit                      commit_seen = 0;
  longint                  class_map_prev = 0;
  longint                  ceil_prev                    [NCLASS];

  // Bus requests between handshake and response
  addr_t                   aw_queue                     [     $];
  addr_t                   ar_queue                     [     $];

  // ---------------------------------------------------------------------------
  // Bus responses
  // ---------------------------------------------------------------------------
  function automatic void sample_bus();
    addr_t addr;
    decerr_write             = 0;
    slverr_read_only         = 0;
    slverr_range             = 0;
    slverr_order             = 0;
    sns_stat_read            = 0;
    energy_read_across_carry = 0;
    blocked_read             = 0;
    if (i_rst_n !== 1'b1) begin
      aw_queue.delete();
      ar_queue.delete();
      return;
    end

    if (o_axil_bvalid && i_axil_bready && aw_queue.size() > 0) begin
      addr = aw_queue.pop_front() & ~addr_t'(3);
      if (o_axil_bresp == RESP_DECERR) decerr_write = 1;
      if (o_axil_bresp == RESP_SLVERR) begin
        if (is_read_only(addr)) slverr_read_only = 1;
        else if (addr == DA_THRESH) slverr_order = 1;
        else slverr_range = 1;
      end
    end
    if (i_axil_awvalid && o_axil_awready) aw_queue.push_back(i_axil_awaddr);

    if (o_axil_rvalid && i_axil_rready && ar_queue.size() > 0) begin
      addr = ar_queue.pop_front() & ~addr_t'(3);
      if (o_axil_rresp == RESP_OKAY) begin
        // The energy only grows in a run, so a high word above the snapshot
        // means that the low word carried after the snapshot was taken
        if (addr == DA_ENERGY_HI && (peek(PEEK_ENERGY) >>> 32) > longint'(o_axil_rdata))
          energy_read_across_carry = 1;
        if (addr >= DA_BLOCKED_BASE && addr < DA_BLOCKED_BASE + addr_t'(8 * NC) && !addr[2] &&
            o_axil_rdata != 0)
          blocked_read = 1;
        if (addr >= DA_SNS_STAT_BASE && addr < DA_SNS_STAT_BASE + addr_t'(4 * NS) &&
            o_axil_rdata[SNS_STAT_EVT_LO+:16] != 0 &&
            int'(o_axil_rdata[SNS_STAT_MIN_LO+:16]) != MIN_NONE)
          sns_stat_read = 1;
      end
    end
    if (i_axil_arvalid && o_axil_arready) ar_queue.push_back(i_axil_araddr);
  endfunction

  // ---------------------------------------------------------------------------
  // Droop path and causes
  // ---------------------------------------------------------------------------
  function automatic void sample_droop(input bit live, input int state);
    longint ctrl;
    longint sns_en;
    longint stale_cfg;
    longint stale_timeout;
    bit     enabled;
    bit     stale;
    cause_t cause;

    cluster_sev_seen       = '0;
    sensor_stale_rose      = 0;
    sensor_stale_recovered = 0;
    stale_severity_used    = 0;
    sensor_ignored         = 0;
    cause_set              = '0;
    cause_cleared          = '0;

    ctrl                   = peek_reg(DA_CTRL);
    sns_en                 = peek_reg(DA_SNS_EN);
    stale_cfg              = peek_reg(DA_STALE_CFG);
    stale_timeout          = stale_cfg & 16'hFFFF;
    cause                  = cause_t'(peek(PEEK_CAUSE));

    if (live && state == int'(DPC_ON))
      for (int c = 0; c < NC; c++) cluster_sev_seen[peek(PEEK_CLUSTER_SEV, c)] = 1;

    for (int s = 0; s < NS; s++) begin
      enabled = ctrl[CTRL_DROOP_EN] && sns_en[s];
      stale   = peek(PEEK_SNS_STALE, s) != 0;
      if (live) begin
        if (stale && !stale_prev[s]) sensor_stale_rose = 1;
        if (!stale && stale_prev[s] && enabled && stale_timeout != 0 &&
            stale_timeout == stale_timeout_prev)
          sensor_stale_recovered = 1;
        if (stale && peek(
                PEEK_SNS_VALID, s
            ) == 0 && peek(
                PEEK_SEV, s
            ) != 0 && state == int'(DPC_ON))
          stale_severity_used = 1;
        if (!enabled && state == int'(DPC_ON) && peek(
                PEEK_SNS_VALID, s
            ) != 0 && peek(
                PEEK_SAMPLE_SEV, s
            ) != 0)
          sensor_ignored = 1;
      end
      stale_prev[s] = stale;
    end
    stale_timeout_prev = stale_timeout;

    if (live) begin
      cause_set     = cause & ~cause_prev;
      cause_cleared = ~cause & cause_prev;
    end
    cause_prev = cause;
  endfunction

  // ---------------------------------------------------------------------------
  // Telemetry and cap updates
  // ---------------------------------------------------------------------------
  function automatic void sample_cap(input bit live);
    longint tlm_stale;
    longint peak_curr;
    longint launches;
    longint hold_full;
    longint kind;
    longint demand;
    longint dmax;
    longint pl_demand    [     2];
    longint icc_demand;
    longint integ        [     2];
    longint class_map;
    longint ceil         [NCLASS];
    longint count        [NCLASS];
    longint base         [NCLASS];
    longint span         [NCLASS];
    longint share        [NCLASS];
    longint total;
    longint safe_limited;
    longint ctrl;
    int     first_level  [NCLASS];
    bit     op_stale;

    peak_curr_cleared    = 0;
    held_strobe_launched = 0;
    tlm_stale_recovered  = 0;
    split_only_update    = 0;
    safe_demand_used     = 0;
    pl1_largest          = 0;
    pl2_largest          = 0;
    icc_largest          = 0;
    integrator_held      = 0;
    class_of_one         = 0;
    class_of_all         = 0;
    empty_class_passed   = 0;
    split_remainder      = 0;
    class_map_adopted    = 0;
    ceiling_adopted      = 0;
    write_during_update  = 0;

    tlm_stale            = peek(PEEK_TLM_STALE);
    launches             = peek(PEEK_LAUNCHES);
    hold_full            = peek(PEEK_HOLD_FULL);
    integ[0]             = peek(PEEK_PL1_INTEG);
    integ[1]             = peek(PEEK_PL2_INTEG);
    if (!live) commit_seen = 0;

    peak_curr = peek_reg(DA_PEAK_CURR);
    if (live) begin
      if (peak_curr == 0 && peak_curr_prev != 0) peak_curr_cleared = 1;
      if (launches != launches_prev && hold_full_prev) held_strobe_launched = 1;
      if (tlm_stale == 0 && tlm_stale_prev && peek(PEEK_SINCE) == 0) tlm_stale_recovered = 1;
    end

    if (live && peek(PEEK_COMMITTED) != 0) begin
      kind         = peek(PEEK_COMMIT_KIND);
      op_stale     = peek(PEEK_OP_STALE) != 0;
      demand       = peek(PEEK_CAP_DEMAND);
      dmax         = peek(PEEK_DMAX);
      pl_demand[0] = peek(PEEK_PL1_DEMAND);
      pl_demand[1] = peek(PEEK_PL2_DEMAND);
      icc_demand   = peek(PEEK_ICC_DEMAND);
      class_map    = peek(PEEK_OP_CLASS_MAP);
      ctrl         = peek(PEEK_OP_CTRL);
      for (int k = 0; k < NCLASS; k++) ceil[k] = peek(PEEK_OP_CEIL, k);

      // Limiters
      if (kind == 2) split_only_update = 1;
      safe_limited = peek(PEEK_OP_SAFE_DEMAND);
      if (safe_limited > dmax) safe_limited = dmax;
      if ((kind == 2 || op_stale) && demand > 0 && demand == safe_limited) safe_demand_used = 1;
      if (kind == 1 && !op_stale) begin
        if (pl_demand[0] > pl_demand[1] && pl_demand[0] > icc_demand) pl1_largest = 1;
        if (pl_demand[1] > pl_demand[0] && pl_demand[1] > icc_demand) pl2_largest = 1;
        if (icc_demand > pl_demand[0] && icc_demand > pl_demand[1]) icc_largest = 1;
        if (ctrl[CTRL_PL1_EN] && dmax > 0 && pl_demand[0] == dmax && integ[0] == integ_prev[0] &&
            peek_reg(
                DA_PL1_KI
            ) != 0 && peek_reg(
                DA_AVG_LONG
            ) > peek_reg(
                DA_PL1_LIMIT
            ))
          integrator_held = 1;
        if (ctrl[CTRL_PL2_EN] && dmax > 0 && pl_demand[1] == dmax && integ[1] == integ_prev[1] &&
            peek_reg(
                DA_PL2_KI
            ) != 0 && peek_reg(
                DA_AVG_SHORT
            ) > peek_reg(
                DA_PL2_LIMIT
            ))
          integrator_held = 1;
      end

      // Class split of the committed operands
      for (int k = 0; k < NCLASS; k++) count[k] = 0;
      for (int c = 0; c < NC; c++) count[(class_map>>(2*c))&3]++;
      total = 0;
      for (int k = 0; k < NCLASS; k++) begin
        span[k] = count[k] * ceil[k];
        base[k] = total;
        total += span[k];
        share[k] = demand - base[k];
        if (share[k] < 0) share[k] = 0;
        if (share[k] > span[k]) share[k] = span[k];
      end
      for (int k = 0; k < NCLASS; k++) begin
        if (count[k] == 1 && share[k] > 0) class_of_one = 1;
        if (count[k] == NC && share[k] > 0) class_of_all = 1;
        if (count[k] == 0)
          for (int j = k + 1; j < NCLASS; j++)
          if (count[j] > 0 && share[j] > 0) empty_class_passed = 1;
        first_level[k] = -1;
      end
      for (int c = 0; c < NC; c++) begin
        int k;
        int level;
        k     = int'((class_map >> (2 * c)) & 3);
        level = int'(peek(PEEK_CAP_LEVEL, c));
        if (first_level[k] < 0) first_level[k] = level;
        else if (level != first_level[k]) split_remainder = 1;
      end

      // Class map and ceilings adopted at this update
      if (commit_seen && class_map != class_map_prev) class_map_adopted = 1;
      for (int k = 0; k < NCLASS; k++) begin
        if (commit_seen && ceil[k] != ceil_prev[k]) ceiling_adopted = 1;
        if (peek_reg(DA_CEIL_BASE + addr_t'(4 * k)) != ceil[k]) write_during_update = 1;
        ceil_prev[k] = ceil[k];
      end
      if (peek_reg(DA_CLASS_MAP) != class_map) write_during_update = 1;
      class_map_prev = class_map;
      commit_seen    = 1;
    end

    peak_curr_prev = peak_curr;
    tlm_stale_prev = tlm_stale != 0;
    launches_prev  = launches;
    hold_full_prev = hold_full != 0;
    integ_prev     = integ;
  endfunction

  // ---------------------------------------------------------------------------
  // Throttle
  // ---------------------------------------------------------------------------
  function automatic void sample_throttle(input bit live, input int state);
    longint ctrl;
    longint alert_level;
    bit     alert_on;
    int     level;
    int     target;
    int     hold_count;
    int     floor_level;
    int     droop;
    int     cap;

    drain_reenabled   = 0;
    drain_ended       = 0;
    droop_in_drain    = 0;
    alert_enabled     = 0;
    alert_disabled    = 0;
    attack_in_hold    = 0;
    release_to_target = 0;
    floor_wins        = 0;

    ctrl              = peek_reg(DA_CTRL);
    alert_level       = peek_reg(DA_ALERT_LEVEL);
    alert_on          = peek(PEEK_ALERT_SYNC) != 0 && ctrl[CTRL_ALERT_EN];

    if (live) begin
      if (state_prev == int'(DPC_DRAIN) && state == int'(DPC_ON)) drain_reenabled = 1;
      if (state_prev == int'(DPC_DRAIN) && state == int'(DPC_OFF)) drain_ended = 1;
      if (state == int'(DPC_ON) && peek(PEEK_ALERT_SYNC) != 0) begin
        if (alert_on && alert_level != 0) alert_enabled = 1;
        if (!ctrl[CTRL_ALERT_EN]) alert_disabled = 1;
      end
    end

    for (int c = 0; c < NC; c++) begin
      level       = int'(peek(PEEK_LEVEL, c));
      target      = int'(peek(PEEK_TARGET, c));
      hold_count  = int'(peek(PEEK_HOLD_CNT, c));
      droop       = int'(peek(PEEK_DROOP_LEVEL, c));
      cap         = int'(peek(PEEK_CAP_LEVEL, c));
      floor_level = int'((peek_reg(DA_CLUSTER_BASE + addr_t'(4 * c)) >> CLUSTER_FLOOR_LO) & 'h1FF);
      if (live) begin
        if (state == int'(DPC_DRAIN) && droop != 0) droop_in_drain = 1;
        if (hold_step_prev[c] && level > level_prev[c]) attack_in_hold = 1;
        if (level < level_prev[c] && level == target_prev[c] && target_prev[c] != 0 &&
            level_prev[c] - level < release_step_prev)
          release_to_target = 1;
        if (state == int'(DPC_ON) && floor_level != 0 && floor_level > droop && floor_level > cap &&
            !(alert_on && alert_level >= floor_level))
          floor_wins = 1;
      end
      // The edge just taken held the level above its target
      hold_step_prev[c]  = target_prev[c] < level_prev[c] && hold_count_prev[c] > 0;
      level_prev[c]      = level;
      target_prev[c]     = target;
      hold_count_prev[c] = hold_count;
    end
    release_step_prev = int'(peek_reg(DA_RELEASE) & 'h1FF);
    state_prev        = state;
  endfunction

  always @(negedge i_clk) begin
    bit live;
    bit reset_done;
    int state;

    reset_done = peek(PEEK_RESET_DONE) != 0;
    live       = reset_done && reset_done_prev;
    state      = int'(peek(PEEK_STATE));

    sample_bus();
    sample_droop(live, state);
    sample_cap(live);
    sample_throttle(live, state);

    reset_while_throttled = rst_n_prev && i_rst_n !== 1'b1 && o_level != '0;
    rst_n_prev            = i_rst_n === 1'b1;
    reset_done_prev       = reset_done;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Droop path
  c_cluster_sev1 :
  cover property (@(posedge i_clk) cluster_sev_seen[1]);
  c_cluster_sev2 :
  cover property (@(posedge i_clk) cluster_sev_seen[2]);
  c_cluster_sev3 :
  cover property (@(posedge i_clk) cluster_sev_seen[3]);
  c_sensor_stale :
  cover property (@(posedge i_clk) sensor_stale_rose);
  c_sensor_stale_recovered :
  cover property (@(posedge i_clk) sensor_stale_recovered);
  c_stale_severity :
  cover property (@(posedge i_clk) stale_severity_used);
  c_sensor_ignored :
  cover property (@(posedge i_clk) sensor_ignored);

  // Bus and registers
  c_slverr_read_only :
  cover property (@(posedge i_clk) slverr_read_only);
  c_slverr_range :
  cover property (@(posedge i_clk) slverr_range);
  c_slverr_order :
  cover property (@(posedge i_clk) slverr_order);
  c_decerr_write :
  cover property (@(posedge i_clk) decerr_write);
  c_peak_curr_clear :
  cover property (@(posedge i_clk) peak_curr_cleared);
  c_sns_stat_read :
  cover property (@(posedge i_clk) sns_stat_read);
  c_energy_carry_read :
  cover property (@(posedge i_clk) energy_read_across_carry);
  c_blocked_read :
  cover property (@(posedge i_clk) blocked_read);
  c_reset_throttled :
  cover property (@(posedge i_clk) reset_while_throttled);

  // Causes, latched and cleared
  c_cause_sns_stale_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_SNS_STALE+:NS] != '0);
  c_cause_sns_stale_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_SNS_STALE+:NS] != '0);
  c_cause_sev3_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_SEV3]);
  c_cause_sev3_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_SEV3]);
  c_cause_tlm_stale_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_TLM_STALE]);
  c_cause_tlm_stale_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_TLM_STALE]);
  c_cause_overrun_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_OVERRUN]);
  c_cause_overrun_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_OVERRUN]);
  c_cause_pl1_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_PL1]);
  c_cause_pl1_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_PL1]);
  c_cause_pl2_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_PL2]);
  c_cause_pl2_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_PL2]);
  c_cause_icc_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_ICC]);
  c_cause_icc_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_ICC]);
  c_cause_alert_set :
  cover property (@(posedge i_clk) cause_set[CAUSE_ALERT]);
  c_cause_alert_clear :
  cover property (@(posedge i_clk) cause_cleared[CAUSE_ALERT]);

  // Telemetry and power cap
  c_held_strobe_launch :
  cover property (@(posedge i_clk) held_strobe_launched);
  c_tlm_stale_recovered :
  cover property (@(posedge i_clk) tlm_stale_recovered);
  c_split_only_update :
  cover property (@(posedge i_clk) split_only_update);
  c_safe_demand :
  cover property (@(posedge i_clk) safe_demand_used);
  c_pl1_largest :
  cover property (@(posedge i_clk) pl1_largest);
  c_pl2_largest :
  cover property (@(posedge i_clk) pl2_largest);
  c_icc_largest :
  cover property (@(posedge i_clk) icc_largest);
  c_integrator_held :
  cover property (@(posedge i_clk) integrator_held);
  c_class_of_one :
  cover property (@(posedge i_clk) class_of_one);
  c_class_of_all :
  cover property (@(posedge i_clk) class_of_all);
  c_empty_class :
  cover property (@(posedge i_clk) empty_class_passed);
  c_split_remainder :
  cover property (@(posedge i_clk) split_remainder);
  c_class_map_adopted :
  cover property (@(posedge i_clk) class_map_adopted);
  c_ceiling_adopted :
  cover property (@(posedge i_clk) ceiling_adopted);
  c_write_during_update :
  cover property (@(posedge i_clk) write_during_update);

  // Throttle
  c_alert_enabled :
  cover property (@(posedge i_clk) alert_enabled);
  c_alert_disabled :
  cover property (@(posedge i_clk) alert_disabled);
  c_floor_wins :
  cover property (@(posedge i_clk) floor_wins);
  c_attack_in_hold :
  cover property (@(posedge i_clk) attack_in_hold);
  c_release_to_target :
  cover property (@(posedge i_clk) release_to_target);
  c_droop_in_drain :
  cover property (@(posedge i_clk) droop_in_drain);
  c_drain_reenabled :
  cover property (@(posedge i_clk) drain_reenabled);
  c_drain_to_off :
  cover property (@(posedge i_clk) drain_ended);
`endif

endmodule
