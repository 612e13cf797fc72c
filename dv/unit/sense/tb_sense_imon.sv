// =============================================================================
// tb_sense_imon.sv : unit testbench for IMON calibration and averages
// =============================================================================

`timescale 1ns / 1ps

module tb_sense_imon;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits and run length
  // ---------------------------------------------------------------------------
  // CAL_LIMIT and ITOT_LIMIT are the specification's latencies. SETTLE bounds
  // the time from a strobe to its averages, which the specification leaves
  // open, and is only the window in which an older average is still accepted.
  localparam int CAL_LIMIT = 8 + 3;
  localparam int ITOT_LIMIT = 4;
  localparam int SETTLE = 16;
  localparam int NSEGMENT = 12;
  localparam int NBATCH = 400;
  localparam int RESET_SEG = 5;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    int t;
    int value;
  } stamp_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  cfg_t                     cfg;
  logic      [     NPH-1:0] imon_valid;
  imon_t     [     NPH-1:0] imon_data;
  logic      [     NPH-1:0] switching;
  logic                     wrap;
  logic                     cal_valid;
  logic      [PH_IDX_W-1:0] cal_phase;
  ical_t                    cal_data;
  ical_t     [     NPH-1:0] avg;
  iraw_avg_t [     NPH-1:0] raw_avg;
  logic      [     NPH-1:0] zc;
  logic                     itot_valid;
  itot_t                    itot;

  mrm_sense_imon u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_imon_valid(imon_valid),
      .i_imon_data (imon_data),
      .i_switching (switching),
      .i_wrap      (wrap),
      .o_cal_valid (cal_valid),
      .o_cal_phase (cal_phase),
      .o_cal_data  (cal_data),
      .o_avg       (avg),
      .o_raw_avg   (raw_avg),
      .o_zc        (zc),
      .o_itot_valid(itot_valid),
      .o_itot      (itot)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  int     cycle;
  int     passed;
  int     failed;

  stamp_t pending_q         [NPH] [$];
  stamp_t avg_q             [NPH] [$];
  stamp_t raw_q             [NPH] [$];
  stamp_t total_q           [  $];
  bit     total_exact_q     [  $];
  longint acc_ref           [NPH];
  longint racc_ref          [NPH];
  int     last_strobe;

  int     cal_latency_max;
  int     total_latency_max;
  int     seen_sat_high;
  int     seen_sat_low;
  int     seen_zc;
  int     seen_no_zc;
  int     seen_exact_total;
  int     seen_cal;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // ical = sat(rnd((code - offset) * gain, 12), 16)
  function automatic int calibrate(int code, int offset, int gain);
    longint product;
    longint rounded;
    product = (longint'(code) - longint'(offset)) * longint'(gain);
    rounded = (product + 64'sd2048) >>> 12;
    if (rounded > 32767) rounded = 32767;
    if (rounded < -32768) rounded = -32768;
    return int'(rounded);
  endfunction

  function automatic void reset_reference();
    for (int p = 0; p < NPH; p++) begin
      pending_q[p].delete();
      avg_q[p].delete();
      raw_q[p].delete();
      avg_q[p].push_back('{t: 0, value: 0});
      raw_q[p].push_back('{t: 0, value: 0});
      acc_ref[p]  = 0;
      racc_ref[p] = 0;
    end
    total_q.delete();
    total_exact_q.delete();
  endfunction

  // Exponential averages of the calibrated and raw samples
  function automatic void take_strobe(int p, int code);
    int     k;
    int     ical;
    longint step;
    k    = int'(cfg.avg_shift);
    ical = calibrate(code, int'(cfg.cal_offset[p]), int'(cfg.cal_gain[p]));
    pending_q[p].push_back('{t: cycle, value: ical});

    step = (longint'(ical) <<< 8) - acc_ref[p];
    acc_ref[p] = acc_ref[p] + (step >>> k);
    step = (longint'(code) <<< 8) - racc_ref[p];
    racc_ref[p] = racc_ref[p] + (step >>> k);

    avg_q[p].push_back('{t: cycle, value: int'(acc_ref[p] >>> 8)});
    raw_q[p].push_back('{t: cycle, value: int'(racc_ref[p] >>> 4)});
    last_strobe = cycle;
    if (ical == 32767) seen_sat_high++;
    if (ical == -32768) seen_sat_low++;
  endfunction

  // An average may show any value from the last settled one on
  function automatic bit avg_in_window(int p, int value);
    while (avg_q[p].size() > 1 && avg_q[p][1].t + SETTLE <= cycle) void'(avg_q[p].pop_front());
    for (int i = 0; i < avg_q[p].size(); i++) if (avg_q[p][i].value == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit raw_in_window(int p, int value);
    while (raw_q[p].size() > 1 && raw_q[p][1].t + SETTLE <= cycle) void'(raw_q[p].pop_front());
    for (int i = 0; i < raw_q[p].size(); i++) if (raw_q[p][i].value == value) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, once per cycle
  // ---------------------------------------------------------------------------
  function automatic void check_outputs();
    stamp_t           sample;
    logic   [NPH-1:0] zc_expected;
    int               latency;

    // Calibrated stream and zero cross
    zc_expected = '0;
    if (cal_valid) begin
      if (pending_q[cal_phase].size() == 0) begin
        check(1'b0, $sformatf("unexpected calibrated sample on phase %0d", cal_phase));
      end else begin
        sample  = pending_q[cal_phase].pop_front();
        latency = int'(cycle - sample.t);
        seen_cal++;
        if (latency > cal_latency_max) cal_latency_max = latency;
        check(latency <= CAL_LIMIT, $sformatf(
              "phase %0d calibrated after %0d cycles", cal_phase, latency));
        check(int'($signed(cal_data)) == sample.value, $sformatf(
              "phase %0d calibrated %0d, expected %0d", cal_phase, cal_data, sample.value));
        if (sample.value < int'($signed(cfg.zc_th))) begin
          zc_expected[cal_phase] = 1'b1;
          seen_zc++;
        end else begin
          seen_no_zc++;
        end
      end
    end
    check(zc == zc_expected, $sformatf("zero cross %b, expected %b", zc, zc_expected));

    for (int p = 0; p < NPH; p++) begin
      if (pending_q[p].size() != 0 && pending_q[p][0].t + CAL_LIMIT < cycle) begin
        check(1'b0, $sformatf("phase %0d sample of cycle %0d never calibrated", p, pending_q[p][0].t
              ));
        void'(pending_q[p].pop_front());
      end
      check(avg_in_window(p, int'($signed(avg[p]))), $sformatf(
            "phase %0d average %0d, expected %0d",
            p,
            $signed(
                avg[p]
            ),
            avg_q[p][avg_q[p].size()-1].value
            ));
      check(raw_in_window(p, int'(raw_avg[p])), $sformatf(
            "phase %0d raw average %0d, expected %0d",
            p,
            raw_avg[p],
            raw_q[p][raw_q[p].size()-1].value
            ));
    end

    // Total current
    if (itot_valid) begin
      if (total_q.size() == 0) begin
        check(1'b0, "unexpected total current");
      end else begin
        sample  = total_q.pop_front();
        latency = int'(cycle - sample.t);
        if (latency > total_latency_max) total_latency_max = latency;
        if (total_exact_q.pop_front()) seen_exact_total++;
        check(latency <= ITOT_LIMIT, $sformatf("total current after %0d cycles", latency));
        check(int'($signed(itot)) == sample.value, $sformatf(
              "total current %0d, expected %0d", itot, sample.value));
      end
    end
    if (total_q.size() != 0 && total_q[0].t + ITOT_LIMIT < cycle) begin
      check(1'b0, $sformatf("wrap of cycle %0d gave no total", total_q[0].t));
      void'(total_q.pop_front());
      void'(total_exact_q.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int wrap_wait;
  int choice;

  function automatic int pick_code(int p);
    choice = $urandom_range(0, 9);
    case (choice)
      0:       return 0;
      1:       return 4095;
      2, 3:    return int'(cfg.cal_offset[p]) + $urandom_range(0, 64) - 32;
      default: return $urandom_range(0, 4095);
    endcase
  endfunction

  function automatic void pick_config();
    for (int p = 0; p < NPH; p++) begin
      choice = $urandom_range(0, 3);
      case (choice)
        0:       cfg.cal_gain[p] = GAIN_W'($urandom_range(0, 65535));
        default: cfg.cal_gain[p] = GAIN_W'(16384 + $urandom_range(0, 1600) - 800);
      endcase
      choice = $urandom_range(0, 3);
      case (choice)
        0:       cfg.cal_offset[p] = IMON_W'($urandom_range(0, 4095));
        default: cfg.cal_offset[p] = IMON_W'(2048 + $urandom_range(0, 400) - 200);
      endcase
    end

    // Two phases with large gain and an offset near either end saturate
    begin
      int high;
      int low;
      high = $urandom_range(0, NPH - 1);
      low  = (high + $urandom_range(1, NPH - 1)) % NPH;
      cfg.cal_gain[high]   = GAIN_W'($urandom_range(49152, 65535));
      cfg.cal_offset[high] = IMON_W'($urandom_range(0, 200));
      cfg.cal_gain[low]    = GAIN_W'($urandom_range(49152, 65535));
      cfg.cal_offset[low]  = IMON_W'($urandom_range(3895, 4095));
    end
    cfg.avg_shift = 4'($urandom_range(0, 15));
    choice = $urandom_range(0, 4);
    case (choice)
      0:       cfg.zc_th = 16'sh8000;
      1:       cfg.zc_th = 16'sh7FFF;
      default: cfg.zc_th = 16'($urandom_range(0, 8000) - 4000);
    endcase
  endfunction

  // Drive one cycle and check the outputs of the cycle before the edge
  task automatic step(input logic [NPH-1:0] strobe);
    int total;

    check_outputs();

    imon_valid = strobe;
    for (int p = 0; p < NPH; p++) begin
      if (strobe[p]) imon_data[p] = imon_t'(pick_code(p));
      else imon_data[p] = imon_t'($urandom_range(0, 4095));
      if (strobe[p] && rst_n) take_strobe(p, int'(imon_data[p]));
    end

    wrap = 1'b0;
    if (wrap_wait > 0) begin
      wrap_wait--;
    end else begin
      wrap      = 1'b1;
      wrap_wait = $urandom_range(2, 40);
      choice    = $urandom_range(0, 5);
      case (choice)
        0:       switching = '1;
        1:       switching = '0;
        default: switching = NPH'($urandom());
      endcase
      if (rst_n) begin
        total = 0;
        if (cycle - last_strobe >= SETTLE) begin
          for (int p = 0; p < NPH; p++) begin
            if (switching[p]) total += avg_q[p][avg_q[p].size()-1].value;
          end
        end else begin
          for (int p = 0; p < NPH; p++) begin
            if (switching[p]) total += int'($signed(avg[p]));
          end
        end
        total_q.push_back('{t: cycle, value: total});
        total_exact_q.push_back(cycle - last_strobe >= SETTLE);
      end
    end
    if (!wrap) switching = NPH'($urandom());

    @(negedge clk);
    cycle++;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step('0);
  endtask

  // Reset in the middle of traffic. Samples in flight are lost, and strobes
  // and wraps during reset are ignored.
  task automatic reset_now(input int cycles);
    rst_n = 1'b0;
    step('1);
    reset_reference();
    repeat (cycles - 1) begin
      step('0);
      check(!cal_valid && !itot_valid && (avg == '0) && (raw_avg == '0),
            "outputs not cleared in reset");
    end
    rst_n = 1'b1;
    idle(NPH);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  logic [NPH-1:0] strobe;
  int             gap;

  initial begin
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    last_strobe       = 0;
    cal_latency_max   = 0;
    total_latency_max = 0;
    seen_sat_high     = 0;
    seen_sat_low      = 0;
    seen_zc           = 0;
    seen_no_zc        = 0;
    seen_exact_total  = 0;
    seen_cal          = 0;
    wrap_wait         = 5;

    cfg               = '0;
    imon_valid        = '0;
    imon_data         = '0;
    switching         = '0;
    wrap              = 1'b0;
    rst_n             = 1'b0;
    reset_reference();
    pick_config();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    for (int segment = 0; segment < NSEGMENT; segment++) begin
      for (int batch = 0; batch < NBATCH; batch++) begin
        if ($urandom_range(0, 4) != 0) strobe = '1;
        else strobe = NPH'($urandom_range(1, 255));
        step(strobe);

        if (segment == RESET_SEG && batch == NBATCH / 2) begin
          idle($urandom_range(0, 10));
          reset_now(3);
        end

        // Channels strobe no closer than NPH cycles
        choice = $urandom_range(0, 2);
        case (choice)
          0:       gap = NPH;
          1:       gap = NPH + $urandom_range(1, 4);
          default: gap = NPH + $urandom_range(5, 16);
        endcase
        idle(gap - 1);
      end

      // Let every average settle and take a total of them
      idle(SETTLE + ITOT_LIMIT);
      wrap_wait = 0;
      idle(ITOT_LIMIT + 2);
      pick_config();
    end

    idle(SETTLE + ITOT_LIMIT);

    // The run must have reached every case it checks
    check(seen_cal > NSEGMENT * NBATCH, "too few calibrated samples");
    check(seen_sat_high > 0 && seen_sat_low > 0, "saturation never reached");
    check(seen_zc > 0 && seen_no_zc > 0, "zero cross not seen both ways");
    check(seen_exact_total >= NSEGMENT, "too few totals of settled averages");

    $display("calibrated samples %0d, worst latency %0d, worst total latency %0d", seen_cal,
             cal_latency_max, total_latency_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sense_imon failed");
    $finish;
  end

endmodule
