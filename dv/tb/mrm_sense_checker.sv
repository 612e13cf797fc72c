// =============================================================================
// mrm_sense_checker.sv : IMON calibration, averages and total current checks
// =============================================================================

module mrm_sense_checker
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input cfg_t                     i_cfg,
    input longint                   i_cycle,
    input logic      [     NPH-1:0] i_imon_valid,
    input imon_t     [     NPH-1:0] i_imon_data,
    input logic                     i_cal_valid,
    input logic      [PH_IDX_W-1:0] i_cal_phase,
    input ical_t                    i_cal_data,
    input ical_t     [     NPH-1:0] i_avg,
    input iraw_avg_t [     NPH-1:0] i_raw_avg,
    input logic      [     NPH-1:0] i_zc,
    input logic      [     NPH-1:0] i_switching,
    input logic                     i_wrap,
    input logic                     i_itot_valid,
    input itot_t                    i_itot,
    input itot_t                    i_est
);

  localparam int LAT_CAL_MAX = 11;
  localparam int LAT_ITOT_MAX = 4;
  localparam int GRACE = 24;
  localparam int NCAND = 4;

  // Statistics for the tests
  int unsigned cal_checked = 0;
  int unsigned itot_checked = 0;
  bit          avg_sync_r;

  function automatic bit in_reset();
    return i_rst_n !== 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // IMON calibration, averages, zero cross and total current
  // ---------------------------------------------------------------------------
  // A configuration change may meet a sample in flight. Inside the grace window
  // after a change, both the old and the new setting are accepted, and the
  // accumulators follow every branch that still matches the design.

  logic   [NPH-1:0][GAIN_W+IMON_W-1:0] cal_cfg_r;
  logic   [    3:0]                    avg_shift_r;
  logic   [   15:0]                    zc_cfg_r;
  longint                              sense_change_r;

  always @(posedge i_clk) begin
    if (in_reset()) begin
      sense_change_r <= -1000;
      avg_shift_r    <= i_cfg.avg_shift;
      zc_cfg_r       <= i_cfg.zc_th;
      for (int p = 0; p < NPH; p++) begin
        cal_cfg_r[p] <= {i_cfg.cal_gain[p], i_cfg.cal_offset[p]};
      end
    end else begin
      if (i_cfg.avg_shift != avg_shift_r || i_cfg.zc_th != zc_cfg_r) sense_change_r <= i_cycle;
      avg_shift_r <= i_cfg.avg_shift;
      zc_cfg_r    <= i_cfg.zc_th;
      for (int p = 0; p < NPH; p++) begin
        if ({i_cfg.cal_gain[p], i_cfg.cal_offset[p]} != cal_cfg_r[p]) sense_change_r <= i_cycle;
        cal_cfg_r[p] <= {i_cfg.cal_gain[p], i_cfg.cal_offset[p]};
      end
    end
  end

  function automatic bit in_grace();
    return i_cycle - sense_change_r <= GRACE;
  endfunction

  // The averages are updated some cycles after their sample, with the
  // AVG_SHIFT of that moment. Pending samples are applied when the average
  // changes, or at the latest when they are PEND_MAX cycles old, trying every
  // AVG_SHIFT seen while they were pending. The accumulators hold fraction bits
  // that the outputs do not show. After a change of AVG_SHIFT the branches
  // cannot always be told apart, so the average checks stop until the next
  // reset.
  localparam int PEND_MAX = 24;

  int            avg_q_sample[NPH] [$];
  longint        avg_q_cycle [NPH] [$];
  logic   [15:0] avg_q_mask  [NPH] [$];
  int            raw_q_sample[NPH] [$];
  longint        raw_q_cycle [NPH] [$];
  logic   [15:0] raw_q_mask  [NPH] [$];
  int            avg_prev_r  [NPH];
  int            raw_prev_r  [NPH];
  always @(posedge i_clk) begin
    if (in_reset()) begin
      avg_sync_r <= 1'b1;
    end else if (i_cfg.avg_shift != avg_shift_r && avg_sync_r) begin
      avg_sync_r <= 1'b0;
      note("AVG_SHIFT changed: average checks stop until the next reset");
    end
  end

  function automatic int avg_step(input bit raw, input int acc, input int sample, input int sh);
    return raw ? mrm_ref_raw_acc(acc, sample, sh) : mrm_ref_avg_acc(acc, sample, sh);
  endfunction

  function automatic int avg_view(input bit raw, input int acc);
    return raw ? (acc >>> 4) : (acc >>> 8);
  endfunction

  // One pending sample applied to every branch, keeping those that show the target
  function automatic int avg_apply(input bit raw, inout int cand[NCAND], input int ncand,
                                   input int sample, input logic [15:0] mask, input int target,
                                   input bit filter);
    int next  [NCAND];
    int count;
    int value;
    bit dup;
    count = 0;
    for (int k = 0; k < ncand; k++)
    for (int sh = 0; sh < 16; sh++) begin
      if (!mask[sh]) continue;
      value = avg_step(raw, cand[k], sample, sh);
      if (filter && avg_view(raw, value) != target) continue;
      dup = 0;
      for (int m = 0; m < count; m++) if (next[m] == value) dup = 1;
      if (!dup && count < NCAND) next[count++] = value;
    end
    for (int k = 0; k < count; k++) cand[k] = next[k];
    return count;
  endfunction

  longint strobe_cycle_q[NPH] [    $];
  int     strobe_code_q [NPH] [    $];
  int     strobe_ical_q [NPH] [    $];
  int     avg_cand      [NPH] [NCAND];
  int     avg_ncand     [NPH];
  int     raw_cand      [NPH] [NCAND];
  int     raw_ncand     [NPH];
  longint zc_due_r      [NPH];
  longint itot_cycle_q  [  $];
  int     itot_sum_q    [  $];
  int     est_acc_exp_r;
  bit     est_known_r;

  always @(posedge i_clk) begin : imon_model
    longint c;
    int ical;
    int ical_now;
    int p;
    int sum;
    int count;
    int value;
    bit found;
    longint t;
    c = i_cycle;
    if (in_reset()) begin
      for (int k = 0; k < NPH; k++) begin
        strobe_cycle_q[k].delete();
        strobe_code_q[k].delete();
        strobe_ical_q[k].delete();
        avg_cand[k][0] = 0;
        avg_ncand[k]   = 1;
        raw_cand[k][0] = 0;
        raw_ncand[k]   = 1;
        avg_q_sample[k].delete();
        avg_q_cycle[k].delete();
        avg_q_mask[k].delete();
        raw_q_sample[k].delete();
        raw_q_cycle[k].delete();
        raw_q_mask[k].delete();
        avg_prev_r[k] = 0;
        raw_prev_r[k] = 0;
        zc_due_r[k]   = -1;
      end
      itot_cycle_q.delete();
      itot_sum_q.delete();
      mrm_ref_est_reset();
      est_known_r = 0;
    end else begin
      // Pending average updates
      for (int k = 0; k < NPH; k++) begin
        for (int j = 0; j < avg_q_mask[k].size(); j++) avg_q_mask[k][j][i_cfg.avg_shift] = 1'b1;
        for (int j = 0; j < raw_q_mask[k].size(); j++) raw_q_mask[k][j][i_cfg.avg_shift] = 1'b1;

        if (int'(i_avg[k]) != avg_prev_r[k]) begin
          found = 0;
          while (!found && avg_q_sample[k].size() > 0) begin
            count = avg_apply(
              0,
              avg_cand[k],
              avg_ncand[k],
              avg_q_sample[k][0],
              avg_q_mask[k][0],
              int'(i_avg[k]),
              avg_q_sample[k].size() == 1
            );
            void'(avg_q_sample[k].pop_front());
            void'(avg_q_cycle[k].pop_front());
            void'(avg_q_mask[k].pop_front());
            avg_ncand[k] = count;
            for (int j = 0; j < count; j++)
            if (avg_view(0, avg_cand[k][j]) == int'(i_avg[k])) found = 1;
          end
          if (found) begin
            count = 0;
            for (int j = 0; j < avg_ncand[k]; j++)
            if (avg_view(0, avg_cand[k][j]) == int'(i_avg[k]))
              avg_cand[k][count++] = avg_cand[k][j];
            avg_ncand[k] = count;
          end
          check(found || !avg_sync_r, $sformatf(
                "phase %0d average %0d, model %0d", k, int'(i_avg[k]), avg_view(0, avg_cand[k][0])
                ));
          if (!found) begin
            avg_cand[k][0] = int'(i_avg[k]) << 8;
            avg_ncand[k]   = 1;
          end
        end else if (avg_q_sample[k].size() > 0 && c - avg_q_cycle[k][0] > PEND_MAX) begin
          count = avg_apply(0, avg_cand[k], avg_ncand[k], avg_q_sample[k][0], avg_q_mask[k][0],
                            int'(i_avg[k]), 1);
          check(count > 0 || !avg_sync_r, $sformatf(
                "phase %0d average %0d, model %0d",
                k,
                int'(i_avg[k]),
                avg_view(
                    0, avg_step(0, avg_cand[k][0], avg_q_sample[k][0], i_cfg.avg_shift)
                )
                ));
          if (count == 0) avg_cand[k][count++] = int'(i_avg[k]) << 8;
          avg_ncand[k] = count;
          void'(avg_q_sample[k].pop_front());
          void'(avg_q_cycle[k].pop_front());
          void'(avg_q_mask[k].pop_front());
        end

        if (int'(i_raw_avg[k]) != raw_prev_r[k]) begin
          found = 0;
          while (!found && raw_q_sample[k].size() > 0) begin
            count = avg_apply(
              1,
              raw_cand[k],
              raw_ncand[k],
              raw_q_sample[k][0],
              raw_q_mask[k][0],
              int'(i_raw_avg[k]),
              raw_q_sample[k].size() == 1
            );
            void'(raw_q_sample[k].pop_front());
            void'(raw_q_cycle[k].pop_front());
            void'(raw_q_mask[k].pop_front());
            raw_ncand[k] = count;
            for (int j = 0; j < count; j++)
            if (avg_view(1, raw_cand[k][j]) == int'(i_raw_avg[k])) found = 1;
          end
          if (found) begin
            count = 0;
            for (int j = 0; j < raw_ncand[k]; j++)
            if (avg_view(1, raw_cand[k][j]) == int'(i_raw_avg[k]))
              raw_cand[k][count++] = raw_cand[k][j];
            raw_ncand[k] = count;
          end
          check(found || !avg_sync_r, $sformatf(
                "phase %0d raw average %0d, model %0d",
                k,
                int'(i_raw_avg[k]),
                avg_view(
                    1, raw_cand[k][0]
                )
                ));
          if (!found) begin
            raw_cand[k][0] = int'(i_raw_avg[k]) << 4;
            raw_ncand[k]   = 1;
          end
        end else if (raw_q_sample[k].size() > 0 && c - raw_q_cycle[k][0] > PEND_MAX) begin
          count = avg_apply(
            1,
            raw_cand[k],
            raw_ncand[k],
            raw_q_sample[k][0],
            raw_q_mask[k][0],
            int'(i_raw_avg[k]),
            1
          );
          check(count > 0 || !avg_sync_r, $sformatf(
                "phase %0d raw average %0d, model %0d",
                k,
                int'(i_raw_avg[k]),
                avg_view(
                    1, avg_step(1, raw_cand[k][0], raw_q_sample[k][0], i_cfg.avg_shift)
                )
                ));
          if (count == 0) raw_cand[k][count++] = int'(i_raw_avg[k]) << 4;
          raw_ncand[k] = count;
          void'(raw_q_sample[k].pop_front());
          void'(raw_q_cycle[k].pop_front());
          void'(raw_q_mask[k].pop_front());
        end
        avg_prev_r[k] = int'(i_avg[k]);
        raw_prev_r[k] = int'(i_raw_avg[k]);
      end

      // Calibrated stream
      if (i_cal_valid) begin
        p = int'(i_cal_phase);

        if (strobe_cycle_q[p].size() == 0) begin
          check(0, $sformatf("phase %0d calibrated sample without a strobe", p));
        end else begin
          t        = strobe_cycle_q[p].pop_front();
          value    = strobe_code_q[p].pop_front();
          ical     = strobe_ical_q[p].pop_front();
          ical_now = mrm_ref_ical(value, int'(i_cfg.cal_gain[p]), int'(i_cfg.cal_offset[p]));
          check(c - t <= LAT_CAL_MAX, $sformatf(
                "phase %0d calibrated %0d cycles after its strobe", p, c - t));
          check(int'(i_cal_data) == ical || int'(i_cal_data) == ical_now, $sformatf(
                "phase %0d code %0d calibrated %0d, model %0d", p, value, int'(i_cal_data), ical));
          cal_checked++;
        end
        avg_q_sample[p].push_back(int'(i_cal_data));
        avg_q_cycle[p].push_back(c);
        avg_q_mask[p].push_back(16'h0);

        if (int'(i_cal_data) < int'(i_cfg.zc_th) && !in_grace()) begin
          if (zc_due_r[p] >= 0 && !in_grace())
            check(0, $sformatf("phase %0d zero cross missing", p));
          zc_due_r[p] = c + 1;
        end
      end

      // Raw strobes
      for (int k = 0; k < NPH; k++) begin
        if (i_imon_valid[k]) begin
          raw_q_sample[k].push_back(int'(i_imon_data[k]));
          raw_q_cycle[k].push_back(c);
          raw_q_mask[k].push_back(16'h0);

          while (strobe_cycle_q[k].size() > 0 && c - strobe_cycle_q[k][0] > LAT_CAL_MAX - 1) begin
            void'(strobe_cycle_q[k].pop_front());
            void'(strobe_code_q[k].pop_front());
            void'(strobe_ical_q[k].pop_front());
            check(0, $sformatf("phase %0d strobe not calibrated in time", k));
          end
          strobe_cycle_q[k].push_back(c);
          strobe_code_q[k].push_back(int'(i_imon_data[k]));
          strobe_ical_q[k].push_back(
              mrm_ref_ical(int'(i_imon_data[k]), int'(i_cfg.cal_gain[k]), int'(i_cfg.cal_offset[k])
              ));
        end
        if (strobe_cycle_q[k].size() > 0 && c - strobe_cycle_q[k][0] > LAT_CAL_MAX) begin
          void'(strobe_cycle_q[k].pop_front());
          void'(strobe_code_q[k].pop_front());
          void'(strobe_ical_q[k].pop_front());
          check(0, $sformatf("phase %0d strobe not calibrated in time", k));
        end

        // Zero cross with the sample or one cycle later
        if (i_zc[k]) begin
          if (zc_due_r[k] >= 0) begin
            zc_due_r[k] = -1;
            pass_n(1);
          end else if (!in_grace()) begin
            check(0, $sformatf("phase %0d zero cross without a sample below ZC_TH", k));
          end
        end else if (zc_due_r[k] >= 0 && c > zc_due_r[k]) begin
          if (!in_grace()) check(0, $sformatf("phase %0d zero cross missing", k));
          zc_due_r[k] = -1;
        end
      end

      // Total current over the switching set
      if (i_wrap) begin
        sum = 0;
        for (int k = 0; k < NPH; k++) if (i_switching[k]) sum += int'(i_avg[k]);
        itot_cycle_q.push_back(c);
        itot_sum_q.push_back(sum);
      end
      if (i_itot_valid) begin
        if (itot_cycle_q.size() == 0) begin
          check(0, "total current without a wrap");
        end else begin
          t   = itot_cycle_q.pop_front();
          sum = itot_sum_q.pop_front();
          check(c - t <= LAT_ITOT_MAX, $sformatf("total current %0d cycles after wrap", c - t));
          check(int'(i_itot) == sum, $sformatf("total current %0d, sum %0d", int'(i_itot), sum));
          itot_checked++;
        end
        if (est_known_r)
          check(int'(i_est) == est_acc_exp_r, $sformatf(
                "load estimate %0d, model %0d", int'(i_est), est_acc_exp_r));
        est_acc_exp_r = mrm_ref_est_update(int'(i_itot), int'(i_cfg.est_k));
        est_known_r   = 1;
      end
      while (itot_cycle_q.size() > 0 && c - itot_cycle_q[0] > LAT_ITOT_MAX) begin
        void'(itot_cycle_q.pop_front());
        void'(itot_sum_q.pop_front());
        check(0, "wrap without a total-current update");
      end
    end
  end

endmodule
