// =============================================================================
// fv_dpc_tlm.sv : telemetry launch, holding and overrun properties
// =============================================================================

module fv_dpc_tlm
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NC = 2
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_tlm_valid,
    input volt_t     i_tlm_volt,
    input curr_t     i_tlm_curr,
    input interval_t i_timeout,
    input logic      i_peak_clr,
    input cap_cfg_t  i_cfg,
    input logic      i_pick
);

  localparam int STEP_W = $clog2(SEQ_LEN + 1);
  localparam int AGE_W = STEP_W + 1;
  localparam interval_t SINCE_MAX = '1;
  localparam logic [15:0] OVERRUNS_MAX = '1;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef struct packed {
    volt_t     volt;
    curr_t     curr;
    interval_t interval;
  } sample_t;

  typedef enum logic [2:0] {
    WATCH_NONE,
    WATCH_PORT,
    WATCH_HELD,
    WATCH_RUN,
    WATCH_DONE,
    WATCH_LOST
  } watch_e;

  // ---------------------------------------------------------------------------
  // Telemetry unit and update sequence, joined as in the top level
  // ---------------------------------------------------------------------------
  logic               launch;
  logic               launch_tlm;
  volt_t              seq_volt;
  curr_t              seq_curr;
  interval_t          seq_interval;
  logic               stale;
  logic               stale_set;
  logic               overrun_set;
  logic      [  15:0] overruns;
  volt_t              last_volt;
  curr_t              last_curr;
  interval_t          last_interval;
  curr_t              peak_curr;
  logic               seq_busy;
  level_t    [NC-1:0] cap_level;
  logic      [  15:0] updates;
  power_t             power;
  power_t             avg_short;
  power_t             avg_long;
  energy_t            energy;
  demand_t            cap_demand;
  demand_t            pl1_demand;
  demand_t            pl2_demand;
  demand_t            icc_demand;
  demand_t            dmax;
  logic               pl1_set;
  logic               pl2_set;
  logic               icc_set;

  mrm_dpc_tlm u_tlm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tlm_valid    (i_tlm_valid),
      .i_tlm_volt     (i_tlm_volt),
      .i_tlm_curr     (i_tlm_curr),
      .i_timeout      (i_timeout),
      .i_peak_clr     (i_peak_clr),
      .i_seq_busy     (seq_busy),
      .o_launch       (launch),
      .o_launch_tlm   (launch_tlm),
      .o_volt         (seq_volt),
      .o_curr         (seq_curr),
      .o_interval     (seq_interval),
      .o_stale        (stale),
      .o_stale_set    (stale_set),
      .o_overrun_set  (overrun_set),
      .o_overruns     (overruns),
      .o_last_volt    (last_volt),
      .o_last_curr    (last_curr),
      .o_last_interval(last_interval),
      .o_peak_curr    (peak_curr)
  );

  mrm_dpc_cap #(
      .NC(NC)
  ) u_cap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_launch    (launch),
      .i_launch_tlm(launch_tlm),
      .i_volt      (seq_volt),
      .i_curr      (seq_curr),
      .i_interval  (seq_interval),
      .i_stale     (stale),
      .o_busy      (seq_busy),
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

  // ---------------------------------------------------------------------------
  // Reference of the capture, launch and holding rules
  // ---------------------------------------------------------------------------
  interval_t        since_r;
  logic             port_r;
  sample_t          port_sample_r;
  logic             held_r;
  sample_t          held_sample_r;
  step_t            step_r;
  logic             run_tlm_r;
  logic      [15:0] overruns_r;
  logic      [15:0] updates_r;
  logic             idle;
  logic             ref_stale;
  logic             ref_launch;
  logic             ref_launch_tlm;
  logic             ref_to_held;
  logic             ref_overrun;
  logic             commit;
  sample_t          ref_sample;
  sample_t          port_sample;

  assign idle = (step_r == '0);
  assign commit = (step_r == step_t'(SEQ_LEN));
  assign ref_stale = (i_timeout != '0) && (since_r >= i_timeout);
  assign ref_launch_tlm = idle && (held_r || port_r);
  assign ref_launch = idle && (held_r || port_r || ref_stale);
  assign ref_sample = held_r ? held_sample_r : port_sample_r;
  assign ref_to_held = port_r && !(idle && !held_r);
  assign ref_overrun = port_r && held_r && !idle;
  assign port_sample = '{
          volt: i_tlm_volt,
          curr: i_tlm_curr,
          interval: (since_r == SINCE_MAX) ? SINCE_MAX : since_r + 1'b1
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r    <= '0;
      port_r     <= 1'b0;
      held_r     <= 1'b0;
      step_r     <= '0;
      run_tlm_r  <= 1'b0;
      overruns_r <= '0;
      updates_r  <= '0;
    end else begin
      since_r <= i_tlm_valid ? '0 : (since_r == SINCE_MAX) ? since_r : since_r + 1'b1;
      port_r  <= i_tlm_valid;
      if (i_tlm_valid) begin
        port_sample_r <= port_sample;
      end
      if (ref_to_held) begin
        held_r        <= 1'b1;
        held_sample_r <= port_sample_r;
      end else if (ref_launch_tlm) begin
        held_r <= 1'b0;
      end
      if (ref_launch) begin
        step_r    <= step_t'(1);
        run_tlm_r <= ref_launch_tlm;
      end else if (commit) begin
        step_r <= '0;
      end else if (!idle) begin
        step_r <= step_r + 1'b1;
      end
      if (ref_overrun && overruns_r != OVERRUNS_MAX) begin
        overruns_r <= overruns_r + 1'b1;
      end
      if (commit && run_tlm_r) begin
        updates_r <= updates_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One sample, chosen freely, followed to its end
  // ---------------------------------------------------------------------------
  watch_e  watch_r;
  sample_t watch_sample_r;
  age_t    watch_age_r;
  logic    watch_launch;
  logic    watch_lost;

  assign watch_launch = ref_launch_tlm &&
      (((watch_r == WATCH_PORT) && !held_r) || (watch_r == WATCH_HELD));
  assign watch_lost = (watch_r == WATCH_HELD) && ref_overrun;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= WATCH_NONE;
    end else begin
      unique case (watch_r)
        WATCH_NONE: begin
          if (i_tlm_valid && i_pick) begin
            watch_r        <= WATCH_PORT;
            watch_sample_r <= port_sample;
            watch_age_r    <= '0;
          end
        end
        WATCH_PORT, WATCH_HELD: begin
          watch_age_r <= watch_age_r + 1'b1;
          if (watch_launch) begin
            watch_r <= WATCH_RUN;
          end else if (watch_lost) begin
            watch_r <= WATCH_LOST;
          end else begin
            watch_r <= WATCH_HELD;
          end
        end
        WATCH_RUN: begin
          if (commit) begin
            watch_r <= WATCH_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  sample_t seq_sample;
  sample_t cap_sample;
  logic    watch_commit_r;
  logic    launch_ok;
  logic    overrun_ok;
  logic    update_ok;
  logic    watch_ok;
  logic    helper_ok;

  assign seq_sample = '{volt: seq_volt, curr: seq_curr, interval: seq_interval};
  assign cap_sample = '{volt: u_cap.volt_r, curr: u_cap.curr_r, interval: u_cap.interval_r};

  always_ff @(posedge i_clk) begin
    watch_commit_r <= i_rst_n && (watch_r == WATCH_RUN) && commit;
  end

  assign launch_ok = (launch == ref_launch) && (launch_tlm == ref_launch_tlm) &&
      (!ref_launch_tlm || (seq_sample == ref_sample));
  assign overrun_ok = (overrun_set == ref_overrun) && (overruns == overruns_r);
  assign update_ok = (seq_busy == !idle) && (updates == updates_r);

  // The followed sample leaves the port or the holding register either by a
  // launch that carries it or by an overrun, waits no longer than one
  // sequence, and is the operand of the update that it launched until the
  // commit, which counts it
  assign watch_ok = (!watch_launch || (launch_tlm && seq_sample == watch_sample_r)) &&
      (!watch_lost || (overrun_set && !launch_tlm)) &&
      (!(watch_r inside {WATCH_PORT, WATCH_HELD}) || (watch_age_r <= age_t'(SEQ_LEN + 1))) &&
      ((watch_r != WATCH_RUN) || (!idle && run_tlm_r && cap_sample == watch_sample_r)) &&
      (!watch_commit_r || (updates == updates_r && (watch_r == WATCH_DONE)));

  assign helper_ok = (u_tlm.since_r == since_r) && (u_tlm.strobe_r == port_r) &&
      (u_tlm.held_r == held_r) && (u_cap.step_r == step_r) &&
      (!port_r || (u_tlm.volt_r == port_sample_r.volt && u_tlm.curr_r == port_sample_r.curr &&
                   u_tlm.interval_r == port_sample_r.interval)) &&
      (!held_r || (u_tlm.held_volt_r == held_sample_r.volt &&
                   u_tlm.held_curr_r == held_sample_r.curr &&
                   u_tlm.held_interval_r == held_sample_r.interval)) &&
      (idle || (u_cap.tlm_r == run_tlm_r)) && (step_r <= step_t'(SEQ_LEN)) &&
      ((watch_r != WATCH_PORT) || (port_r && port_sample_r == watch_sample_r &&
                                   watch_age_r == '0)) &&
      ((watch_r != WATCH_HELD) || (held_r && held_sample_r == watch_sample_r &&
                                   watch_age_r != '0 && (idle ?
                                   (watch_age_r <= age_t'(SEQ_LEN + 1)) :
                                   (watch_age_r <= age_t'(step_r))))) &&
      ((watch_r != WATCH_RUN) || (!idle && run_tlm_r));

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  a_launch :
  assert property (@(posedge i_clk) init_r || launch_ok);
  a_overrun :
  assert property (@(posedge i_clk) init_r || overrun_ok);
  a_update :
  assert property (@(posedge i_clk) init_r || update_ok);
  a_watch :
  assert property (@(posedge i_clk) init_r || watch_ok);
  // Controls leave the helper out, so that a property shows the fault
`ifndef FORMAL_NO_HELPER
  a_helper :
  assert property (@(posedge i_clk) init_r || helper_ok);
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[5];
  int unsigned hits [5];

  a_launch :
  assert property (launch_ok)
  else fails[0]++;
  a_overrun :
  assert property (overrun_ok)
  else fails[1]++;
  a_update :
  assert property (update_ok)
  else fails[2]++;
  a_watch_launch :
  assert property (watch_launch |-> launch_tlm && seq_sample == watch_sample_r)
  else fails[3]++;
  a_watch_lost :
  assert property (watch_lost |-> overrun_set && !launch_tlm)
  else fails[3]++;
  a_watch_wait :
  assert property ((watch_r == WATCH_PORT) |-> ##[1:SEQ_LEN+2] (watch_r inside {WATCH_RUN, WATCH_LOST}))
  else fails[3]++;
  a_watch_commit :
  assert property (watch_launch |=> (cap_sample == watch_sample_r) [* SEQ_LEN] ##1
      (updates == $past(
      updates, 1
  ) + 16'd1))
  else fails[3]++;
  a_helper :
  assert property (helper_ok)
  else fails[4]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(launch_tlm && held_r);
      hits[1] += 32'(overrun_set);
      hits[2] += 32'(commit && run_tlm_r);
      hits[3] += 32'(watch_lost);
      hits[4] += 32'(watch_launch && watch_r == WATCH_HELD);
    end
  end
`endif

endmodule
