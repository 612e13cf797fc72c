// =============================================================================
// mrm_tests_regs.sv : register map, bus responses and time base test
// =============================================================================

module mrm_tests_regs
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  localparam data_t ALL = 32'hFFFF_FFFF;

  // Sticky flags in HINT_STATUS
  localparam int STICKY_TAG_LIVE = 17;
  localparam int STICKY_PREFETCH_OFF = 18;
  localparam int STICKY_TOO_FAR = 19;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  typedef struct packed {
    addr_t addr;
    data_t value;
  } reg_value_t;

  localparam int N_RESET = 44;
  localparam reg_value_t RESET_TABLE[N_RESET] = '{
      '{A_ID, ID_VALUE},
      '{A_CTRL, 32'h0},
      '{A_PHASE_CFG, 32'h0000_FF18},
      '{A_PERIOD, 32'd360},
      '{A_MIN_TIME, 32'h0000_120B},
      '{A_DUTY_LIM, 32'h4000_0000},
      '{A_VREF, 32'd9600},
      '{A_SS_STEP, 32'h0040_0040},
      '{A_RLL, 32'h0},
      '{A_BANK_MAP, 32'h0},
      '{A_COEF_COMMIT, 32'h0},
      '{A_COEF_BASE + 12'h00, 32'h0},
      '{A_COEF_BASE + 12'h04, 32'h0},
      '{A_COEF_BASE + 12'h08, 32'h0},
      '{A_COEF_BASE + 12'h0C, 32'h0},
      '{A_COEF_BASE + 12'h10, 32'h0},
      '{A_COEF_BASE + 12'h14, 32'h0},
      '{A_COEF_BASE + 12'h18, 32'h0},
      '{A_FP_ENTRY, 32'h0000_FFFF},
      '{A_FP_EXIT, 32'h0},
      '{A_FP_SLOPE, 32'h0000_FFFF},
      '{A_FP_TIME, 32'h0040_0002},
      '{A_FP_SETTLE, 32'h0019_0100},
      '{A_EST_CFG, 32'd10},
      '{A_HYST, 32'h0},
      '{A_DWELL, 32'd36000},
      '{A_ADD_TH_BASE + 12'h0, 32'h0},
      '{A_ADD_TH_BASE + 12'h4, 32'h0},
      '{A_ADD_TH_BASE + 12'h8, 32'h0},
      '{A_ADD_TH_BASE + 12'hC, 32'h0},
      '{A_WAKE_TIMEOUT, 32'd36000},
      '{A_WAKE_DEFAULT, 32'd10800},
      '{A_OFF_MIN, 32'd3600},
      '{A_STUCK_TIMEOUT, 32'd36000},
      '{A_BAL_GAIN, 32'h0},
      '{A_BAL_LIM, 32'h0},
      '{A_SENSE_CFG, 32'h0000_0026},
      '{A_ZC_TH, 32'h0},
      '{A_OC_CFG, 32'd8},
      '{A_OV_CFG, 32'h0004_00C8},
      '{A_UV_CFG, 32'h0004_0338},
      '{A_VINUV_CFG, 32'h0640_7080},
      '{A_HINT_CFG, 32'd2},
      '{A_SKIP_MARGIN, 32'h0072_0010}
  };

  localparam int N_ZERO = 14;
  localparam addr_t ZERO_AT_RESET[N_ZERO] = '{
      A_RAIL_CAUSE,
      A_IRQ_EN,
      A_IRQ_STATUS,
      A_DROP_COUNT,
      A_TIME_HI,
      A_HINT_TS_LO,
      A_HINT_TS_HI,
      A_HINT_CMD,
      A_HINT_CANCEL,
      A_HINT_EVENT,
      A_HINT_STATUS,
      A_HINT_DROPS,
      A_PHASE_CAUSE_BASE,
      A_PHASE_CAUSE_BASE + 12'h1C
  };

  task automatic reset_values(input string when);
    for (int k = 0; k < N_RESET; k++)
      tb.u_lib.rd_check(RESET_TABLE[k].addr, RESET_TABLE[k].value, ALL, $sformatf("%s value", when
                        ));
    for (int p = 0; p < NPH; p++) begin
      tb.u_lib.rd_check(A_CAL_BASE + addr_t'(4 * p), 32'h0800_4000, ALL, $sformatf(
                        "%s CAL[%0d]", when, p));
      tb.u_lib.rd_check(A_OCL_BASE + addr_t'(4 * p), 32'h0000_0FFF, ALL, $sformatf(
                        "%s OC_LIMIT[%0d]", when, p));
      tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), 32'h0, ALL, $sformatf(
                        "%s PHASE_CAUSE[%0d]", when, p));
    end
    for (int k = 0; k < N_ZERO; k++)
      tb.u_lib.rd_check(ZERO_AT_RESET[k], 32'h0, ALL, $sformatf("%s zero", when));

    // Loop OFF, nothing switching, every populated phase usable
    tb.u_lib.rd_check(A_STATUS, 32'h00FF_0000, 32'hFFFF_0F07, $sformatf("%s STATUS", when));
  endtask

  // ---------------------------------------------------------------------------
  // Access in the first cycle after the reset is released
  // ---------------------------------------------------------------------------
  longint release_cycle;
  longint rst_rise_cycle;
  bit     outputs_quiet;

  always @(posedge i_clk) begin
    if (tb.u_dut.rst_n === 1'b1 && rst_rise_cycle < 0) rst_rise_cycle = tb.u_axi.cycle_r;
    if (tb.i_rst_n === 1'b0 && !(tb.o_pwm == '0 && tb.o_phase_en == '0 && tb.o_irq == 1'b0))
      outputs_quiet = 0;
  end

  task automatic first_cycle_access();
    data_t data;
    tb.u_lib.hold_reset();
    outputs_quiet  = 1;
    rst_rise_cycle = 0;
    tb.u_lib.wait_cycles(6);
    tb.u_axi.zero_delay = 1;
    fork
      begin
        tb.u_axi.read(A_ID, RESP_OKAY, data);
        check(data == ID_VALUE, $sformatf("ID read at reset release 0x%08h", data));
      end
      tb.u_axi.write(A_DWELL, 32'd12345, 4'hF, RESP_OKAY);
      begin
        tb.u_lib.wait_cycles(3);
        check(!tb.o_axil_arready && !tb.o_axil_awready && !tb.o_axil_wready,
              "AXI ready during reset");
        rst_rise_cycle = -1;
        tb.u_lib.release_reset();
        @(posedge i_clk);
        release_cycle = tb.u_axi.cycle_r;
      end
    join
    tb.u_axi.zero_delay = 0;
    check(outputs_quiet, "PWM, enables or interrupt active during reset");
    note($sformatf(
         "reset sampled high at %0d, internal release seen at %0d, AR %0d AW %0d W %0d",
         release_cycle,
         rst_rise_cycle,
         tb.u_axi.ar_cycle,
         tb.u_axi.aw_cycle,
         tb.u_axi.w_cycle
         ));
    check(rst_rise_cycle - release_cycle == 2, $sformatf(
          "internal reset released %0d cycles after i_rst_n was sampled high",
          rst_rise_cycle - release_cycle
          ));
    check(tb.u_axi.ar_cycle == rst_rise_cycle, $sformatf(
          "read address taken %0d cycles after the release", tb.u_axi.ar_cycle - rst_rise_cycle));
    check(tb.u_axi.aw_cycle == rst_rise_cycle && tb.u_axi.w_cycle == rst_rise_cycle, $sformatf(
          "write taken %0d/%0d cycles after the release",
          tb.u_axi.aw_cycle - rst_rise_cycle,
          tb.u_axi.w_cycle - rst_rise_cycle
          ));
    tb.u_lib.rd_check(A_DWELL, 32'd12345, ALL, "DWELL written at reset release");
    tb.u_lib.wr(A_DWELL, 32'd36000);
  endtask

  // ---------------------------------------------------------------------------
  // DECERR and SLVERR
  // ---------------------------------------------------------------------------
  localparam int N_HOLE = 12;
  localparam addr_t HOLES[N_HOLE] = '{
      12'h02C,
      12'h04C,
      12'h07C,
      12'h0BC,
      12'h1C8,
      12'h3FC,
      12'h108,
      12'h1C0,
      12'h1FC,
      12'h21C,
      12'h400,
      12'hFFC
  };

  localparam int N_RO = 16;
  localparam addr_t READ_ONLY[N_RO] = '{
      A_ID,
      A_STATUS,
      A_IRQ_STATUS,
      A_PHASE_STATUS_BASE,
      A_PHASE_STATUS_BASE + 12'h1C,
      A_IMON_AVG_BASE,
      A_TRIM_BASE + 12'h1C,
      A_ITOTAL,
      A_VIN_FILT,
      A_FF,
      A_DUTY,
      A_COMP_U,
      A_COMP_I,
      A_EST,
      A_SHARE,
      A_HINT_EVENT
  };

  task automatic decode_errors();
    data_t data;
    for (int k = 0; k < N_HOLE; k++) begin
      tb.u_lib.rd_expect(HOLES[k], RESP_DECERR, data);
      tb.u_lib.wr_expect(HOLES[k], ALL, 4'hF, RESP_DECERR);
    end
    for (int k = 0; k < N_RO; k++) tb.u_lib.wr_expect(READ_ONLY[k], ALL, 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_ID, ID_VALUE, ALL, "ID after writes");
  endtask

  task automatic range_errors();
    int bad_period[4] = '{0, 359, 901, 1023};
    int bad_phase_cfg[5] = '{'hFF10, 'hFF19, 'hFF1F, 'hFF08, 'hFF98};
    int bad_est[4] = '{0, 5, 17, 31};
    int bad_settle[5] = '{'h0019_007F, 'h0019_0201, 'h0009_0100, 'h0000_0100, 'h0019_0FFF};

    foreach (bad_period[k]) tb.u_lib.wr_expect(A_PERIOD, data_t'(bad_period[k]), 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_PERIOD, 32'd360, ALL, "PERIOD after range errors");
    tb.u_lib.wr_expect(A_PERIOD, 32'd900, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_PERIOD, 32'd900, ALL, "PERIOD 900");
    tb.u_lib.wr_expect(A_PERIOD, 32'd360, 4'hF, RESP_OKAY);

    foreach (bad_phase_cfg[k])
      tb.u_lib.wr_expect(A_PHASE_CFG, data_t'(bad_phase_cfg[k]), 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_PHASE_CFG, 32'h0000_FF18, ALL, "PHASE_CFG after range errors");
    tb.u_lib.wr_expect(A_PHASE_CFG, 32'h0000_0F81, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_PHASE_CFG, 32'h0000_0F81, ALL, "PHASE_CFG N_MIN 8 N_CFG 1");
    tb.u_lib.wr_expect(A_PHASE_CFG, 32'h0000_FF18, 4'hF, RESP_OKAY);

    foreach (bad_est[k]) tb.u_lib.wr_expect(A_EST_CFG, data_t'(bad_est[k]), 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_EST_CFG, 32'd10, ALL, "EST_CFG after range errors");
    tb.u_lib.wr_expect(A_EST_CFG, 32'd6, 4'hF, RESP_OKAY);
    tb.u_lib.wr_expect(A_EST_CFG, 32'd16, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_EST_CFG, 32'd16, ALL, "EST_CFG 16");
    tb.u_lib.wr_expect(A_EST_CFG, 32'd10, 4'hF, RESP_OKAY);

    foreach (bad_settle[k])
      tb.u_lib.wr_expect(A_FP_SETTLE, data_t'(bad_settle[k]), 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_FP_SETTLE, 32'h0019_0100, ALL, "FP_SETTLE after range errors");
    tb.u_lib.wr_expect(A_FP_SETTLE, 32'h000A_0080, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_FP_SETTLE, 32'h000A_0080, ALL, "FP_SETTLE at its lower edges");
    tb.u_lib.wr_expect(A_FP_SETTLE, 32'h00FF_0200, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_FP_SETTLE, 32'h00FF_0200, ALL, "FP_SETTLE at its upper edges");
    tb.u_lib.wr_expect(A_FP_SETTLE, 32'h0019_0100, 4'hF, RESP_OKAY);

    // SKIP_MARGIN [11:0] from 1 to 4095, SKIP_K [23:16] any value
    tb.u_lib.wr_expect(A_SKIP_MARGIN, 32'h00FF_0000, 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_SKIP_MARGIN, 32'h0072_0010, ALL, "SKIP_MARGIN after a write of zero");
    tb.u_lib.wr_expect(A_SKIP_MARGIN, 32'd1, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_SKIP_MARGIN, 32'd1, ALL, "SKIP_MARGIN 1, SKIP_K 0");
    tb.u_lib.wr_expect(A_SKIP_MARGIN, 32'h00FF_0FFF, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_SKIP_MARGIN, 32'h00FF_0FFF, ALL, "SKIP_MARGIN 4095, SKIP_K 255");
    tb.u_lib.wr_expect(A_SKIP_MARGIN, 32'h0072_0010, 4'hF, RESP_OKAY);

    // LL_K [19:16] from 0 to 10; a refused write changes neither field
    tb.u_lib.wr_expect(A_RLL, 32'h000A_00CD, 4'hF, RESP_OKAY);
    tb.u_lib.rd_check(A_RLL, 32'h000A_00CD, ALL, "RLL with LL_K 10");
    tb.u_lib.wr_expect(A_RLL, 32'h000B_0001, 4'hF, RESP_SLVERR);
    tb.u_lib.rd_check(A_RLL, 32'h000A_00CD, ALL, "RLL after a write of LL_K 11");
    tb.u_lib.wr_expect(A_RLL, 32'h0, 4'hF, RESP_OKAY);
  endtask

  task automatic command_errors();
    tb.u_lib.wr_expect(A_COEF_COMMIT, 32'h1, 4'b0111, RESP_SLVERR);
    tb.u_lib.wr_expect(A_HINT_CMD, 32'h0001_0005, 4'b1110, RESP_SLVERR);
    tb.u_lib.wr_expect(A_HINT_CANCEL, 32'h5, 4'b1011, RESP_SLVERR);
    tb.u_lib.wr_expect(A_TIME_HI, 32'h1, 4'b0111, RESP_SLVERR);
    tb.u_lib.rd_check(A_COEF_COMMIT, 32'h0, ALL, "COEF_COMMIT after a partial write");
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h0, ALL, "HINT_STATUS after partial writes");
    tb.u_lib.rd_check(A_HINT_CMD, 32'h0, ALL, "HINT_CMD result after a partial write");
    tb.u_lib.rd_check(A_TIME_HI, 32'h0, ALL, "TIME_HI after a partial write");
  endtask

  // ---------------------------------------------------------------------------
  // Hint pushes, sticky flags and the table guard on TIME_HI
  // ---------------------------------------------------------------------------
  task automatic read_time(output longint value);
    data_t low;
    data_t high;
    tb.u_lib.rd(A_TIME_LO, low);
    tb.u_lib.rd(A_TIME_HI, high);
    value = longint'({high[15:0], low});
  endtask

  task automatic push_hint(input longint ts, input int tag, input int load, input int duration,
                           input logic [1:0] resp, input int result, input string what);
    tb.u_lib.wr(A_HINT_TS_LO, data_t'(ts[31:0]));
    tb.u_lib.wr(A_HINT_TS_HI, data_t'(ts[47:32]));
    tb.u_lib.wr_expect(A_HINT_CMD, data_t'((duration << 16) | (load << 6) | tag), 4'hF, resp);
    tb.u_lib.rd_check(A_HINT_CMD, data_t'(result), 32'h7, $sformatf("%s push result", what));
  endtask

  task automatic pop_event(input int outcome, input int tag, input string what);
    data_t data;
    tb.u_lib.rd(A_HINT_EVENT, data);
    check(data[31] && data[10:8] == 3'(outcome) && data[5:0] == 6'(tag), $sformatf(
          "%s event 0x%08h, expected outcome %0d tag %0d", what, data, outcome, tag));
  endtask

  task automatic hint_errors();
    longint now;

    // Prefetch off
    read_time(now);
    push_hint(now + 64'd1_000_000, 3, 4, 1, RESP_SLVERR, 4, "PREFETCH_OFF");
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h1 << STICKY_PREFETCH_OFF, ALL, "PREFETCH_OFF flag");
    tb.u_lib.wr(A_IRQ_EN, 32'h1 << IRQ_HINT_ERROR);
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq == 1'b1, "o_irq low with a hint error enabled");
    tb.u_lib.rd_check(A_IRQ_STATUS, 32'h1 << IRQ_HINT_ERROR, ALL, "IRQ_STATUS hint error");
    tb.u_lib.wr(A_HINT_STATUS, 32'h1 << STICKY_TAG_LIVE);
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h1 << STICKY_PREFETCH_OFF, ALL, "W1C of another flag");
    tb.u_lib.wr(A_HINT_STATUS, 32'h1 << STICKY_PREFETCH_OFF);
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h0, ALL, "PREFETCH_OFF cleared");
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq == 1'b0, "o_irq high after the flag was cleared");
    tb.u_lib.wr(A_IRQ_EN, 32'h0);

    // Prefetch on, one live hint far ahead
    tb.u_lib.wr(A_CTRL, 32'h1 << CTRL_PREFETCH_EN);
    read_time(now);
    push_hint(now + 64'd1_000_000_000, 9, 4, 1, RESP_OKAY, 0, "far hint");
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h1, 32'h1F, "one live hint");
    push_hint(now + 64'd1_000_000_000, 9, 4, 1, RESP_SLVERR, 3, "TAG_LIVE");
    push_hint(now + (64'd1 << 46) + (64'd1 << 40), 10, 4, 1, RESP_SLVERR, 5, "TOO_FAR");
    tb.u_lib.rd_check(A_HINT_STATUS, (32'h1 << STICKY_TAG_LIVE) | (32'h1 << STICKY_TOO_FAR) | 1,
                      32'h001F_001F, "TAG_LIVE and TOO_FAR flags");
    push_hint(now - 64'd1_000_000, 11, 4, 1, RESP_OKAY, 1, "EXPIRED");
    pop_event(3, 11, "EXPIRED");

    // TIME_HI is refused while the table holds a hint
    tb.u_lib.wr_expect(A_TIME_HI, 32'h0, 4'hF, RESP_SLVERR);
    tb.u_lib.wr(A_HINT_CANCEL, 32'd9);
    pop_event(4, 9, "CANCELLED");
    tb.u_lib.wr(A_HINT_CANCEL, 32'd9);
    pop_event(6, 9, "CANCEL_MISS");
    tb.u_lib.rd_check(A_HINT_EVENT, 32'h0, ALL, "empty event log");
    tb.u_lib.rd_check(A_HINT_CANCEL, 32'h0, ALL, "HINT_CANCEL reads zero");
    tb.u_lib.wr(A_HINT_STATUS, 32'h001F_0000);
    tb.u_lib.rd_check(A_HINT_STATUS, 32'h0, ALL, "HINT_STATUS cleared");
    read_time(now);
    tb.u_lib.wr(A_TIME_LO, data_t'(now[31:0]));
    tb.u_lib.wr_expect(A_TIME_HI, data_t'(now[47:32]), 4'hF, RESP_OKAY);
    tb.u_lib.wr(A_CTRL, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Byte strobes and unlisted bits
  // ---------------------------------------------------------------------------
  task automatic byte_strobes();
    tb.u_lib.wr(A_DWELL, 32'h1122_3344);
    tb.u_lib.wr_expect(A_DWELL, 32'hAABB_CCDD, 4'b0101, RESP_OKAY);
    tb.u_lib.rd_check(A_DWELL, 32'h11BB_33DD, ALL, "DWELL bytes 0 and 2");
    tb.u_lib.wr_expect(A_DWELL, 32'h5566_7788, 4'b1010, RESP_OKAY);
    tb.u_lib.rd_check(A_DWELL, 32'h55BB_77DD, ALL, "DWELL bytes 1 and 3");
    tb.u_lib.wr_expect(A_DWELL, ALL, 4'b0000, RESP_OKAY);
    tb.u_lib.rd_check(A_DWELL, 32'h55BB_77DD, ALL, "DWELL with no strobe");
    tb.u_lib.wr(A_DWELL, 32'd36000);

    tb.u_lib.wr_expect(A_ADD_TH_BASE + 12'h4, 32'hDEAD_BEEF, 4'b0011, RESP_OKAY);
    tb.u_lib.rd_check(A_ADD_TH_BASE + 12'h4, 32'h0000_BEEF, ALL, "ADD_TH_B low half");
    tb.u_lib.wr(A_ADD_TH_BASE + 12'h4, 32'h0);

    tb.u_lib.wr(A_CAL_BASE + 12'h14, ALL);
    tb.u_lib.rd_check(A_CAL_BASE + 12'h14, 32'h0FFF_FFFF, ALL, "CAL[5] fields");
    tb.u_lib.wr_expect(A_CAL_BASE + 12'h14, 32'h1234_5678, 4'b1000, RESP_OKAY);
    tb.u_lib.rd_check(A_CAL_BASE + 12'h14, 32'h02FF_FFFF, ALL, "CAL[5] top byte");
    tb.u_lib.wr(A_CAL_BASE + 12'h14, 32'h0800_4000);

    tb.u_lib.wr(A_COEF_BASE + 12'h08, 32'h0080_0000);
    tb.u_lib.rd_check(A_COEF_BASE + 12'h08, 32'hFF80_0000, ALL, "COEF_B1 sign extension");
    tb.u_lib.wr(A_COEF_BASE + 12'h08, 32'hFF12_3456);
    tb.u_lib.rd_check(A_COEF_BASE + 12'h08, 32'h0012_3456, ALL, "COEF_B1 upper byte ignored");
    tb.u_lib.wr(A_COEF_BASE + 12'h08, 32'h0);

    tb.u_lib.wr(A_HYST, ALL);
    tb.u_lib.rd_check(A_HYST, 32'h0000_FFFF, ALL, "HYST width");
    tb.u_lib.wr(A_HYST, 32'h0);
    tb.u_lib.wr(A_OV_CFG, ALL);
    tb.u_lib.rd_check(A_OV_CFG, 32'h00FF_03FF, ALL, "OV_CFG fields");
    tb.u_lib.wr(A_OV_CFG, 32'h0004_00C8);
    tb.u_lib.wr(A_BAL_LIM, ALL);
    tb.u_lib.rd_check(A_BAL_LIM, 32'h0000_7FFF, ALL, "BAL_LIM width");
    tb.u_lib.wr(A_BAL_LIM, 32'h0);
    tb.u_lib.wr(A_WAKE_DEFAULT, ALL);
    tb.u_lib.rd_check(A_WAKE_DEFAULT, 32'h000F_FFFF, ALL, "WAKE_DEFAULT width");
    tb.u_lib.wr(A_WAKE_DEFAULT, 32'd10800);
  endtask

  // ---------------------------------------------------------------------------
  // Write-one-to-clear causes
  // ---------------------------------------------------------------------------
  task automatic w1c_causes();
    // NO_PHASE from RAIL_EN with nothing populated
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_0018);
    tb.u_lib.wr(A_IRQ_EN, 32'h8);
    tb.u_lib.wr(A_CTRL, 32'h1);
    tb.u_lib.wait_cycles(4);
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h8, ALL, "NO_PHASE latched");
    tb.u_lib.rd_check(A_CTRL, 32'h0, ALL, "RAIL_EN cleared by the trip");
    tb.u_lib.rd_check(A_IRQ_STATUS, 32'h8, 32'hF, "IRQ_STATUS NO_PHASE");
    check(tb.o_irq == 1'b1, "o_irq low with NO_PHASE enabled");
    tb.u_lib.wr(A_RAIL_CAUSE, 32'h7);
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h8, ALL, "NO_PHASE after W1C of other bits");
    tb.u_lib.wr(A_RAIL_CAUSE, 32'h8);
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, ALL, "NO_PHASE cleared");
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq == 1'b0, "o_irq high after NO_PHASE was cleared");
    tb.u_lib.wr(A_IRQ_EN, 32'h0);
    tb.u_lib.wr(A_PHASE_CFG, 32'h0000_FF18);

    // STAGE_FAULT on phase 2, cleared only once the line is low
    mrm_plant_set("stage_fault2", 1.0);
    tb.u_lib.wait_cycles(10);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h8, 32'h2, ALL, "STAGE_FAULT on phase 2");
    tb.u_lib.rd_check(A_STATUS, 32'h00FB_0000, 32'h00FF_0000, "usable mask with phase 2 faulted");
    tb.u_lib.rd_check(A_IRQ_STATUS, 32'h0000_0400, 32'h0000_FF00, "IRQ_STATUS phase 2");
    tb.u_lib.wr(A_IRQ_EN, 32'h1 << (IRQ_PHASE_LSB + 1));
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq == 1'b1, "o_irq low with STAGE_FAULT enabled");
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h8, 32'h2);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h8, 32'h2, ALL,
                      "STAGE_FAULT kept while the line is high");
    mrm_plant_set("stage_fault2", 0.0);
    tb.u_lib.wait_cycles(10);
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h8, 32'h1D);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h8, 32'h2, ALL,
                      "STAGE_FAULT after W1C of other bits");
    tb.u_lib.wr(A_PHASE_CAUSE_BASE + 12'h8, 32'h2);
    tb.u_lib.rd_check(A_PHASE_CAUSE_BASE + 12'h8, 32'h0, ALL, "STAGE_FAULT cleared");
    tb.u_lib.rd_check(A_STATUS, 32'h00FF_0000, 32'h00FF_0000, "usable mask restored");
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq == 1'b0, "o_irq high after STAGE_FAULT was cleared");
    tb.u_lib.wr(A_IRQ_EN, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  task automatic time_base();
    data_t  low;
    longint first;
    longint second;
    longint first_ar;
    longint loaded;
    longint load_cycle;
    longint elapsed;

    // Counting ticks
    tb.u_lib.rd(A_TIME_LO, low);
    first_ar = tb.u_axi.ar_cycle;
    first = longint'(low);
    tb.u_lib.wait_cycles(1000);
    tb.u_lib.rd(A_TIME_LO, low);
    second  = longint'(low);
    elapsed = tb.u_axi.ar_cycle - first_ar;
    check(second - first >= elapsed - 2 && second - first <= elapsed + 2, $sformatf(
          "TIME_LO advanced %0d over %0d cycles", second - first, elapsed));

    // Load close to a carry into the high word
    loaded = 64'h1234_FFFF_FF00;
    tb.u_lib.wr(A_TIME_LO, 32'hFFFF_FF00);
    tb.u_lib.wr(A_TIME_HI, 32'hABCD_1234);
    load_cycle = (tb.u_axi.aw_cycle > tb.u_axi.w_cycle) ? tb.u_axi.aw_cycle : tb.u_axi.w_cycle;
    read_time(second);
    elapsed = tb.u_axi.ar_cycle - load_cycle;
    check(second - loaded >= 0 && second - loaded <= elapsed + 4, $sformatf(
          "time 0x%012h read %0d cycles after loading 0x%012h", second, elapsed, loaded));
    tb.u_lib.wait_cycles(300);
    read_time(second);
    elapsed = tb.u_axi.ar_cycle - load_cycle;
    check(second[47:32] == 16'h1235, $sformatf("high word 0x%04h after the carry", second[47:32]));
    check(second - loaded >= elapsed - 16 && second - loaded <= elapsed + 4, $sformatf(
          "time 0x%012h read %0d cycles after loading 0x%012h", second, elapsed, loaded));

    // TIME_HI returns the word captured by the last TIME_LO read
    tb.u_lib.rd(A_TIME_LO, low);
    tb.u_lib.wr(A_TIME_LO, 32'h0000_0000);
    tb.u_lib.wr(A_TIME_HI, 32'h0000_0042);
    tb.u_lib.rd_check(A_TIME_HI, 32'h0000_1235, ALL, "TIME_HI before a new TIME_LO read");
    read_time(second);
    check(second[47:32] == 16'h0042 && second[31:0] < 1000, $sformatf(
          "time 0x%012h after loading 0x0042_00000000", second));
  endtask

  // ---------------------------------------------------------------------------
  // Dropped error samples
  // ---------------------------------------------------------------------------
  task automatic dropped_samples();
    data_t data;
    mrm_plant_set("verr_period", 10.0);
    tb.u_lib.wait_cycles(3000);
    mrm_plant_set("verr_period", 36.0);
    tb.u_lib.wait_cycles(200);
    tb.u_lib.rd(A_DROP_COUNT, data);
    check(data > 0 && int'(data) == tb.u_dut.u_checker.drops_exp_r, $sformatf(
          "DROP_COUNT %0d, model %0d", data, tb.u_dut.u_checker.drops_exp_r));
    tb.u_lib.wr(A_DROP_COUNT, 32'h1);
    tb.u_lib.rd_check(A_DROP_COUNT, 32'h0, ALL, "DROP_COUNT cleared by a write");
  endtask

  // ---------------------------------------------------------------------------
  // Back-pressure with reads and writes in parallel
  // ---------------------------------------------------------------------------
  task automatic back_pressure();
    int saved_ready;
    int saved_delay;
    saved_ready = tb.u_axi.ready_percent;
    saved_delay = tb.u_axi.max_valid_delay;
    tb.u_axi.ready_percent = 20;
    tb.u_axi.max_valid_delay = 8;
    fork
      begin
        data_t value;
        addr_t addr;
        // ADD_TH_D holds one 16-bit field
        for (int k = 0; k < 40; k++) begin
          addr  = A_ADD_TH_BASE + addr_t'(4 * (k % 4));
          value = random32();
          tb.u_lib.wr(addr, value);
          tb.u_lib.rd_check(addr, value, (k % 4 == 3) ? 32'h0000_FFFF : ALL,
                            "back-pressure write and read back");
        end
      end
      begin
        for (int k = 0; k < 40; k++) begin
          tb.u_lib.rd_check(A_ID, ID_VALUE, ALL, "ID under back-pressure");
          tb.u_lib.rd_check(A_VREF, 32'd9600, ALL, "VREF under back-pressure");
        end
      end
    join
    for (int k = 0; k < 4; k++) tb.u_lib.wr(A_ADD_TH_BASE + addr_t'(4 * k), 32'h0);
    tb.u_axi.ready_percent   = saved_ready;
    tb.u_axi.max_valid_delay = saved_delay;
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic run();
    first_cycle_access();
    reset_values("reset");
    decode_errors();
    range_errors();
    command_errors();
    byte_strobes();
    reset_values("after error writes");
    hint_errors();
    w1c_causes();
    time_base();
    dropped_samples();
    back_pressure();

    // Last, because the checker stops its average checks on a shift change
    tb.u_lib.wr(A_SENSE_CFG, ALL);
    tb.u_lib.rd_check(A_SENSE_CFG, 32'h0000_0FFF, ALL, "SENSE_CFG width");
    tb.u_lib.wr(A_SENSE_CFG, 32'h26);
  endtask

endmodule
