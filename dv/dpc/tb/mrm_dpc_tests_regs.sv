// =============================================================================
// mrm_dpc_tests_regs.sv : DPC register, cause and reset tests
// =============================================================================

module mrm_dpc_tests_regs
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic i_clk
);

  function automatic bit own_test(input string name);
    return name inside {"regs", "causes", "sns_stat", "snapshot", "reset_alone",
                        "reset_traffic", "first_access"};
  endfunction

  task automatic run(input string name);
    case (name)
      "regs":          regs();
      "causes":        causes();
      "sns_stat":      sns_stat();
      "snapshot":      snapshot();
      "reset_alone":   reset_alone();
      "reset_traffic": reset_traffic();
      "first_access":  first_access();
      default:         check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  // ===========================================================================
  // Reset values
  // ===========================================================================
  addr_t read_only_regs[] = '{
      DA_UPDATES,
      DA_POWER,
      DA_AVG_SHORT,
      DA_AVG_LONG,
      DA_PEAK_CURR,
      DA_CAP_DEMAND,
      DA_PL1_DEMAND,
      DA_PL2_DEMAND,
      DA_ICC_DEMAND,
      DA_DMAX,
      DA_OVERRUNS,
      DA_TLM_LAST,
      DA_INTERVAL,
      DA_ENERGY_LO,
      DA_ENERGY_HI
  };

  typedef struct {
    addr_t addr;
    data_t value;
    string name;
  } reg_value_t;

  function automatic void reset_table(ref reg_value_t entries[$]);
    entries = {};
    entries.push_back('{DA_ID, DPC_ID_VALUE, "ID"});
    entries.push_back('{DA_CTRL, 0, "CTRL"});
    entries.push_back('{DA_STATUS, 0, "STATUS"});
    entries.push_back('{DA_CAUSE, 0, "CAUSE"});
    entries.push_back('{DA_IRQ_EN, 0, "IRQ_EN"});
    entries.push_back('{DA_SNS_EN, 0, "SNS_EN"});
    entries.push_back('{DA_THRESH, {8'h0, RST_TH3, RST_TH2, RST_TH1}, "THRESH"});
    entries.push_back('{DA_SEV_LEVEL1, data_t'(RST_LVL1), "SEV_LEVEL1"});
    entries.push_back('{DA_SEV_LEVEL2, data_t'(RST_LVL2), "SEV_LEVEL2"});
    entries.push_back('{DA_SEV_LEVEL3, data_t'(RST_LVL3), "SEV_LEVEL3"});
    entries.push_back('{DA_STALE_CFG, data_t'({RST_STALE_SEV, RST_STALE_TIMEOUT}), "STALE_CFG"});
    entries.push_back('{DA_ALERT_LEVEL, data_t'(RST_ALERT_LEVEL), "ALERT_LEVEL"});
    entries.push_back('{DA_HOLD, data_t'(RST_HOLD), "HOLD"});
    entries.push_back('{DA_RELEASE, {RST_RELEASE_INT, 7'h0, RST_RELEASE_STEP}, "RELEASE"});
    entries.push_back('{DA_CLASS_MAP, 0, "CLASS_MAP"});
    entries.push_back('{DA_TLM_TIMEOUT, data_t'(RST_TLM_TIMEOUT), "TLM_TIMEOUT"});
    for (int k = 0; k < NCLASS; k++)
    entries.push_back('{DA_CEIL_BASE + addr_t'(4 * k), data_t'(RST_CEIL), $sformatf("CEIL%0d", k)});
    entries.push_back('{DA_SAFE_DEMAND, data_t'(RST_SAFE_DEMAND), "SAFE_DEMAND"});
    entries.push_back('{DA_AVG_K, data_t'({RST_K_LONG, 8'h0} | RST_K_SHORT), "AVG_K"});
    entries.push_back('{DA_PL1_LIMIT, data_t'(RST_PL_LIMIT), "PL1_LIMIT"});
    entries.push_back('{DA_PL1_KP, data_t'(RST_GAIN), "PL1_KP"});
    entries.push_back('{DA_PL1_KI, data_t'(RST_GAIN), "PL1_KI"});
    entries.push_back('{DA_PL2_LIMIT, data_t'(RST_PL_LIMIT), "PL2_LIMIT"});
    entries.push_back('{DA_PL2_KP, data_t'(RST_GAIN), "PL2_KP"});
    entries.push_back('{DA_PL2_KI, data_t'(RST_GAIN), "PL2_KI"});
    entries.push_back('{DA_ICC_LIMIT, data_t'(RST_ICC_LIMIT), "ICC_LIMIT"});
    entries.push_back('{DA_ICC_HYST, data_t'(RST_ICC_HYST), "ICC_HYST"});
    entries.push_back('{DA_ICC_STEP, data_t'(RST_ICC_STEP), "ICC_STEP"});
    for (int s = 0; s < NS; s++)
    entries.push_back('{tb_dpc.u_lib.a_offset(s), 0, $sformatf("OFFSET%0d", s)});
    for (int c = 0; c < NC; c++)
    entries.push_back('{tb_dpc.u_lib.a_cluster(c), 0, $sformatf("CLUSTER%0d", c)});
    foreach (read_only_regs[r]) entries.push_back('{read_only_regs[r], 0, "telemetry"});
    for (int s = 0; s < NS; s++)
    entries.push_back('{tb_dpc.u_lib.a_sns_stat(s), data_t'(CORR_NONE), $sformatf("SNS_STAT%0d", s)
                      });
    for (int c = 0; c < NC; c++) begin
      entries.push_back('{tb_dpc.u_lib.a_level(c), 0, $sformatf("LEVEL%0d", c)});
      entries.push_back('{tb_dpc.u_lib.a_blocked_lo(c) + 4, 0, $sformatf("BLOCKED_HI%0d", c)});
    end
  endfunction

  task automatic check_reset_values(input string when);
    reg_value_t entries[$];
    reset_table(entries);
    foreach (entries[r])
      tb_dpc.u_lib.rd_check(entries[r].addr, entries[r].value, {when, " ", entries[r].name});
  endtask

  // ===========================================================================
  // Ranges, order, strobes, read-only and unmapped
  // ===========================================================================
  typedef struct {
    addr_t addr;
    data_t good;
    data_t bad;
    string name;
  } range_case_t;

  task automatic range_write(input range_case_t rc);
    data_t value_before;
    tb_dpc.u_lib.wr(rc.addr, rc.good);
    tb_dpc.u_lib.rd(rc.addr, value_before);
    tb_dpc.u_lib.wr_expect(rc.addr, rc.bad, RESP_SLVERR);
    tb_dpc.u_lib.rd_check(rc.addr, value_before, {rc.name, " unchanged after SLVERR"});
  endtask

  task automatic regs();
    range_case_t cases[$];
    data_t data;
    addr_t unmapped[] = '{
        12'h07C,
        12'h0A0,
        12'h0BC,
        12'h134,
        12'h160,
        12'h17C,
        12'h1C0,
        12'h1FC,
        12'h280,
        12'h400,
        12'hFFC
    };

    check_reset_values("reset");

    // Field ranges at both edges of each range
    cases.push_back('{DA_SEV_LEVEL1, 256, 257, "SEV_LEVEL1"});
    cases.push_back('{DA_SEV_LEVEL2, 0, 511, "SEV_LEVEL2"});
    cases.push_back('{DA_SEV_LEVEL3, 255, 300, "SEV_LEVEL3"});
    cases.push_back('{DA_ALERT_LEVEL, 256, 257, "ALERT_LEVEL"});
    cases.push_back('{DA_RELEASE, tb_dpc.u_lib.release_word(256, 65535),
                    tb_dpc.u_lib.release_word(257, 1), "RELEASE step 257"});
    cases.push_back('{DA_RELEASE, tb_dpc.u_lib.release_word(1, 1), tb_dpc.u_lib.release_word(0, 16),
                    "RELEASE step 0"});
    cases.push_back('{DA_RELEASE, tb_dpc.u_lib.release_word(8, 16), tb_dpc.u_lib.release_word(8, 0),
                    "RELEASE interval 0"});
    for (int k = 0; k < NCLASS; k++)
      cases.push_back('{tb_dpc.u_lib.a_ceil(k), 256, 257, $sformatf("CEIL%0d", k)});
    cases.push_back('{DA_SAFE_DEMAND, 4096, 4097, "SAFE_DEMAND"});
    cases.push_back('{DA_ICC_STEP, 4096, 8191, "ICC_STEP"});
    cases.push_back('{DA_AVG_K, 32'h0000_1414, 32'h0000_1415, "AVG_K short 21"});
    cases.push_back('{DA_AVG_K, 32'h0000_0000, 32'h0000_1500, "AVG_K long 21"});
    cases.push_back('{tb_dpc.u_lib.a_cluster(3), tb_dpc.u_lib.cluster_word(8'hFF, 256),
                    tb_dpc.u_lib.cluster_word(8'h01, 257), "CLUSTER3 floor"});
    cases.push_back('{DA_THRESH, tb_dpc.u_lib.thresh_word(200, 200, 200),
                    tb_dpc.u_lib.thresh_word(200, 201, 100), "THRESH TH2 above TH1"});
    cases.push_back('{DA_THRESH, tb_dpc.u_lib.thresh_word(120, 100, 80),
                    tb_dpc.u_lib.thresh_word(120, 100, 101), "THRESH TH3 above TH2"});
    foreach (cases[k]) range_write(cases[k]);

    // Unlisted bits are ignored, so only the field is judged
    tb_dpc.u_lib.wr(DA_SEV_LEVEL1, 32'hFFFF_FE40);
    tb_dpc.u_lib.rd_check(DA_SEV_LEVEL1, 32'h40, "SEV_LEVEL1 unlisted bits");
    tb_dpc.u_lib.wr(DA_CTRL, 32'hFFFF_FFC0);
    tb_dpc.u_lib.rd_check(DA_CTRL, 0, "CTRL unlisted bits");
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(2), 32'h0000_0080);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_offset(2), 32'hFFFF_FF80, "OFFSET2 sign extension");
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(2), 32'h0000_007F);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_offset(2), 32'h0000_007F, "OFFSET2 positive");

    // Byte strobes, with the order check on the merged word
    tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(100, 50, 20));
    tb_dpc.u_lib.wr_expect(DA_THRESH, 32'h0000_0028, RESP_SLVERR, 4'b0001);
    tb_dpc.u_lib.rd_check(DA_THRESH, tb_dpc.u_lib.thresh_word(100, 50, 20),
                          "THRESH merged refusal");
    tb_dpc.u_lib.wr_expect(DA_THRESH, 32'hAA00_1E00, RESP_OKAY, 4'b0010);
    tb_dpc.u_lib.rd_check(DA_THRESH, tb_dpc.u_lib.thresh_word(100, 30, 20), "THRESH byte 1");
    tb_dpc.u_lib.wr_expect(DA_HOLD, 32'h1234_5678, RESP_OKAY, 4'b0010);
    tb_dpc.u_lib.rd_check(DA_HOLD, 32'h0000_5600, "HOLD byte 1 of 0x100");
    tb_dpc.u_lib.wr_expect(DA_RELEASE, 32'h0020_0001, RESP_OKAY, 4'b0110);
    tb_dpc.u_lib.rd_check(DA_RELEASE, tb_dpc.u_lib.release_word(8, 32), "RELEASE bytes 1 and 2");
    tb_dpc.u_lib.wr_expect(DA_RELEASE, 32'h0000_0000, RESP_SLVERR, 4'b1100);
    tb_dpc.u_lib.wr_expect(DA_SAFE_DEMAND, 32'h0000_1100, RESP_SLVERR, 4'b0010);
    tb_dpc.u_lib.wr_expect(DA_SAFE_DEMAND, 32'h0000_0F00, RESP_OKAY, 4'b0010);
    tb_dpc.u_lib.rd_check(DA_SAFE_DEMAND, 32'h0000_0F00, "SAFE_DEMAND byte 1");
    tb_dpc.u_lib.wr_expect(DA_PL1_LIMIT, 32'h0000_0000, RESP_OKAY, 4'b0000);
    tb_dpc.u_lib.rd_check(DA_PL1_LIMIT, data_t'(RST_PL_LIMIT), "PL1_LIMIT with no strobe");

    // Address bits 1:0 are ignored
    tb_dpc.u_lib.wr(DA_HOLD + 12'h2, 32'h0000_0033);
    tb_dpc.u_lib.rd_check(DA_HOLD + 12'h1, 32'h0000_0033, "HOLD at an unaligned address");

    // Read-only registers refuse writes and keep their values
    tb_dpc.u_lib.wr_expect(DA_ID, 32'h0, RESP_SLVERR);
    tb_dpc.u_lib.wr_expect(DA_STATUS, 32'hFFFF_FFFF, RESP_SLVERR);
    foreach (read_only_regs[r]) begin
      if (read_only_regs[r] == DA_PEAK_CURR) tb_dpc.u_lib.wr(read_only_regs[r], 32'hFFFF_FFFF);
      else tb_dpc.u_lib.wr_expect(read_only_regs[r], 32'hFFFF_FFFF, RESP_SLVERR);
      tb_dpc.u_lib.rd_check(read_only_regs[r], 0, "read-only after a write");
    end
    tb_dpc.u_lib.wr_expect(tb_dpc.u_lib.a_sns_stat(1), 32'h0, RESP_SLVERR);
    tb_dpc.u_lib.wr_expect(tb_dpc.u_lib.a_level(5), 32'h10, RESP_SLVERR);
    tb_dpc.u_lib.wr_expect(tb_dpc.u_lib.a_blocked_lo(5), 32'h10, RESP_SLVERR);
    tb_dpc.u_lib.wr_expect(tb_dpc.u_lib.a_blocked_lo(5) + 4, 32'h10, RESP_SLVERR);
    tb_dpc.u_lib.rd_check(DA_ID, DPC_ID_VALUE, "ID after a write");

    // Unmapped addresses
    foreach (unmapped[k]) begin
      tb_dpc.u_lib.wr_expect(unmapped[k], 32'hFFFF_FFFF, RESP_DECERR);
      tb_dpc.u_lib.rd_expect(unmapped[k], RESP_DECERR, data);
    end

    // Reads and writes in flight together on the two paths
    fork
      for (int k = 0; k < 40; k++) tb_dpc.u_lib.wr(DA_HOLD, data_t'(k));
      for (int k = 0; k < 40; k++) tb_dpc.u_lib.rd(DA_HOLD, data);
    join
    tb_dpc.u_lib.rd_check(DA_HOLD, 39, "HOLD after parallel traffic");
  endtask

  // ===========================================================================
  // Causes, W1C and the interrupt
  // ===========================================================================
  task automatic causes();
    data_t cause;
    bit reached;
    longint start;

    // Alert cause with ALERT_EN clear, then a sensor stale and SEV3
    tb_dpc.u_drv.alert_set(1);
    tb_dpc.u_lib.wait_cycles(6);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "ALERT cause with ALERT_EN clear");
    tb_dpc.u_lib.rd_check(DA_STATUS, 32'h1 << STATUS_ALERT, "STATUS.ALERT");
    check(tb_dpc.o_irq == 0, "no interrupt with IRQ_EN clear");

    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wr(DA_STALE_CFG, 32'h0003_0040);
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_0005);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h2);
    tb_dpc.u_drv.sensor_set(2, 150, 0);
    tb_dpc.u_lib.wait_cycles(100);
    tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(140, 120, 100));
    tb_dpc.u_drv.sensor_set(0, 90, 1);
    tb_dpc.u_lib.wait_cycles(4);
    tb_dpc.u_drv.sensor_set(0, 150, 1);
    tb_dpc.u_lib.rd_check(DA_CAUSE, (32'h1 << CAUSE_ALERT) | (32'h1 << CAUSE_SEV3) | 32'h4,
                          "ALERT, SEV3 and SNS_STALE2 causes");

    // Interrupt from the enabled causes only
    tb_dpc.u_lib.wr(DA_IRQ_EN, 32'h1 << CAUSE_SEV3);
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 1, "interrupt from SEV3");
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h1 << CAUSE_SEV3);
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 0, "interrupt falls after the SEV3 clear");
    tb_dpc.u_lib.rd_check(DA_CAUSE, (32'h1 << CAUSE_ALERT) | 32'h4, "SEV3 cleared alone");

    // A strobe limited to byte 0 clears only the sensor causes
    tb_dpc.u_lib.wr_expect(DA_CAUSE, 32'hFFFF_FFFF, RESP_OKAY, 4'b0001);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "byte 0 clears SNS_STALE only");
    tb_dpc.u_lib.wr(DA_IRQ_EN, 32'h7FFF);
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 1, "interrupt from ALERT");
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h0000_BFFF);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT, "zero bits keep ALERT");

    // A cause set while it is cleared stays set: alert pulses during clears
    tb_dpc.u_drv.alert_set(0);
    fork
      repeat (20) begin
        tb_dpc.u_drv.alert_set(1);
        tb_dpc.u_lib.wait_cycles(random_range(1, 6));
        tb_dpc.u_drv.alert_set(0);
        tb_dpc.u_lib.wait_cycles(random_range(1, 6));
      end
      repeat (20) tb_dpc.u_lib.wr(DA_CAUSE, 32'h1 << CAUSE_ALERT);
    join
    tb_dpc.u_lib.wait_cycles(6);
    tb_dpc.u_lib.rd(DA_CAUSE, cause);
    tb_dpc.u_lib.wr(DA_CAUSE, 32'h7FFF);
    tb_dpc.u_lib.wait_cycles(2);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 0, "every cause cleared");
    check(tb_dpc.o_irq == 0, "interrupt low with no cause");

    // The cause of a stale sensor latches again at the next rise
    tb_dpc.u_drv.sensor_set(2, 150, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(2, 150, 0);
    start = tb_dpc.cycle;
    tb_dpc.u_lib.wait_cycles(80);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h4, "SNS_STALE2 latched again");
    check(tb_dpc.o_irq == 1, "interrupt from SNS_STALE2");
    tb_dpc.u_lib.wr(DA_IRQ_EN, 0);
    tb_dpc.u_lib.wait_cycles(2);
    check(tb_dpc.o_irq == 0, "interrupt falls with IRQ_EN");
  endtask

  // ===========================================================================
  // Sensor statistics, read-clear
  // ===========================================================================
  task automatic sns_stat();
    data_t stat;
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_00FF);
    tb_dpc.u_lib.wr(DA_THRESH, tb_dpc.u_lib.thresh_word(140, 120, 100));
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(1), 32'h0000_00F6);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h2);
    tb_dpc.u_drv.sensors_set(200, 0);
    for (int s = 0; s < NS; s++) tb_dpc.u_lib.rd(tb_dpc.u_lib.a_sns_stat(s), stat);

    // Sensor 1 (offset -10): 150, 115 (event), 128, 110 (no event), 150, 90
    tb_dpc.u_drv.sensor_set(1, 150, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(1, 115, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(1, 128, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(1, 110, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(1, 150, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(1, 90, 1);
    tb_dpc.u_lib.wait_cycles(1);
    tb_dpc.u_drv.sensor_set(1, 200, 0);
    tb_dpc.u_lib.wait_cycles(4);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_sns_stat(1), (32'd2 << 16) | 32'd80,
                          "SNS_STAT1 two events, lowest 80");
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_sns_stat(1), data_t'(CORR_NONE), "SNS_STAT1 cleared");

    // A negative corrected code reads sign-extended in MIN
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(4), 32'h0000_0080);
    tb_dpc.u_drv.sensor_set(4, 3, 1);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_drv.sensor_set(4, 3, 0);
    tb_dpc.u_lib.wait_cycles(3);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_sns_stat(4), (32'd1 << 16) | 32'h0000_FF83,
                          "SNS_STAT4 MIN of -125");

    // Reads while samples keep arriving: the model judges each value
    tb_dpc.u_drv.sensors_plant(0);
    fork
      repeat (300) begin
        for (int s = 0; s < NS; s++)
        tb_dpc.u_drv.sensor_set(s, random_range(80, 160), random_below(2));
        @(posedge i_clk);
      end
      repeat (40) tb_dpc.u_lib.rd(tb_dpc.u_lib.a_sns_stat(random_below(NS)), stat);
    join
    tb_dpc.u_drv.sensors_set(200, 0);

    // A disabled sensor keeps no statistics
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'h0000_00FE);
    tb_dpc.u_lib.rd(tb_dpc.u_lib.a_sns_stat(0), stat);
    tb_dpc.u_drv.sensor_set(0, 60, 1);
    tb_dpc.u_lib.wait_cycles(5);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_sns_stat(0), data_t'(CORR_NONE), "disabled sensor 0");
  endtask

  // ===========================================================================
  // 64-bit snapshots
  // ===========================================================================
  task automatic snapshot();
    longint unsigned first;
    longint unsigned second;
    data_t high_again;

    // Energy grows by P x interval at each strobe update
    tb_dpc.u_drv.tlm_periodic(90, 16'h1800, 16'h1000, 40);
    tb_dpc.u_lib.wait_cycles(3000);
    tb_dpc.u_lib.rd64(DA_ENERGY_LO, first);
    tb_dpc.u_lib.rd_check(DA_ENERGY_HI, data_t'(first >> 32), "ENERGY_HI read twice");
    tb_dpc.u_lib.wait_cycles(2000);
    tb_dpc.u_lib.rd64(DA_ENERGY_LO, second);
    check(second > first, $sformatf("energy grew from %0d to %0d", first, second));

    // Reads racing the commits, every one judged by the model
    repeat (60) begin
      tb_dpc.u_lib.rd64(DA_ENERGY_LO, second);
      tb_dpc.u_lib.wait_cycles(random_below(60));
    end
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);

    // Blocked count at level 256 from the floor of cluster 7
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(7), tb_dpc.u_lib.cluster_word(0, 256));
    tb_dpc.u_lib.wr(DA_CTRL, 32'h1);
    tb_dpc.u_lib.wait_cycles(500);
    tb_dpc.u_lib.rd64(tb_dpc.u_lib.a_blocked_lo(7), first);
    tb_dpc.u_lib.wait_cycles(100);
    tb_dpc.u_lib.rd(tb_dpc.u_lib.a_blocked_lo(7) + 4, high_again);
    check(high_again == data_t'(first >> 32), "BLOCKED_HI7 holds its snapshot");
    tb_dpc.u_lib.rd64(tb_dpc.u_lib.a_blocked_lo(7), second);
    check(second >= first + 100, $sformatf("blocked count 7 from %0d to %0d", first, second));
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_blocked_lo(6) + 4, 0, "BLOCKED_HI6 with no low read");
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  // Throttled state with the bus busy: floors, a droop and strobes
  task automatic busy_setup();
    tb_dpc.u_lib.droop_setup(140, 120, 100);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(2), tb_dpc.u_lib.cluster_word(8'h04, 256));
    tb_dpc.u_lib.wr(DA_IRQ_EN, 32'h7FFF);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_drv.sensor_set(0, 95, 1);
    tb_dpc.u_drv.tlm_periodic(100, 16'h1800, 16'h1000);
    tb_dpc.u_lib.wait_cycles(400);
    check(tb_dpc.o_level[0] == 256 && tb_dpc.o_level[2] == 256, "throttled before the reset");
    check(tb_dpc.o_irq == 1, "interrupt before the reset");
  endtask

  task automatic reset_alone();
    longint release_edge;
    busy_setup();

    // Fail-open from the first edge with the reset input low. Strobes and
    // samples keep arriving in reset and must be ignored, and they stop
    // before the release so that none is taken after it.
    tb_dpc.u_lib.assert_reset();
    repeat (2) @(posedge i_clk);
    check(tb_dpc.o_issue_en == '1 && tb_dpc.o_level == '0 && !tb_dpc.o_irq,
          "fail-open one edge into the reset");
    tb_dpc.u_lib.wait_cycles(300);
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    tb_dpc.u_drv.sensors_set(150, 0);
    tb_dpc.u_lib.wait_cycles(2);
    tb_dpc.u_lib.release_reset(release_edge);
    tb_dpc.u_lib.wait_cycles(4);
    check_reset_values("after reset");
    check(tb_dpc.o_issue_en == '1 && tb_dpc.o_level == '0, "fail-open after the reset");

    // One-cycle reset pulse
    busy_setup();
    tb_dpc.u_drv.tlm_periodic(0, 0, 0);
    tb_dpc.u_lib.assert_reset();
    tb_dpc.u_lib.release_reset(release_edge);
    check(tb_dpc.o_issue_en == '1 && tb_dpc.o_level == '0, "fail-open after a one-cycle reset");
    tb_dpc.u_lib.wait_cycles(4);
    tb_dpc.u_lib.rd_check(DA_CTRL, 0, "CTRL after a one-cycle reset");
    tb_dpc.u_lib.rd_check(DA_UPDATES, 0, "UPDATES after a one-cycle reset");

    // An alert high through the release latches its cause as a rise
    tb_dpc.u_drv.sensors_set(150, 0);
    tb_dpc.u_drv.alert_set(1);
    tb_dpc.u_lib.assert_reset();
    tb_dpc.u_lib.wait_cycles(5);
    tb_dpc.u_lib.release_reset(release_edge);
    tb_dpc.u_lib.wait_cycles(6);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h1 << CAUSE_ALERT,
                          "ALERT cause of an alert held through reset");
    tb_dpc.u_drv.alert_set(0);
  endtask

  // Reset at a random point of random traffic, several times. Accesses caught
  // by the reset end as aborted, and the traffic stops before the release.
  bit traffic_on = 0;

  task automatic reset_traffic();
    longint release_edge;
    data_t  data;
    for (int round = 0; round < 8; round++) begin
      busy_setup();
      traffic_on = 1;
      fork
        while (traffic_on) begin
          case (random_below(
              4
          ))
            0: tb_dpc.u_lib.wr(DA_HOLD, data_t'(random_below(1000)));
            1: tb_dpc.u_lib.rd(DA_ENERGY_LO, data);
            2: tb_dpc.u_lib.rd(tb_dpc.u_lib.a_sns_stat(random_below(NS)), data);
            default: tb_dpc.u_lib.wr(DA_CAUSE, 32'h7FFF);
          endcase
        end
        while (traffic_on) tb_dpc.u_lib.rd(DA_CAUSE, data);
        begin
          tb_dpc.u_lib.wait_cycles(random_range(5, 200));
          tb_dpc.u_lib.assert_reset();
          tb_dpc.u_lib.wait_cycles(random_range(1, 10));
          traffic_on = 0;
          tb_dpc.u_drv.tlm_periodic(0, 0, 0);
          tb_dpc.u_drv.sensors_set(150, 0);
          tb_dpc.u_lib.wait_cycles(2);
          tb_dpc.u_lib.release_reset(release_edge);
        end
      join
      tb_dpc.u_lib.wait_cycles(4);
      check_reset_values($sformatf("round %0d", round));
    end
    figure("reset_traffic", "aborted_transfers", $sformatf("%0d", tb_dpc.u_axi.abort_count));
    check(tb_dpc.u_axi.abort_count > 0, "some transfers caught by a reset");
  endtask

  // Requests present in the first cycle after the internal reset release
  task automatic first_access();
    longint release_edge;
    data_t  data;
    for (int round = 0; round < 4; round++) begin
      tb_dpc.u_lib.assert_reset();
      tb_dpc.u_lib.wait_cycles(3);
      tb_dpc.u_axi.zero_delay = 1;
      tb_dpc.u_lib.release_reset(release_edge);
      @(posedge i_clk);

      // Valid from cycle r + 2, taken at edge r + 2
      fork
        tb_dpc.u_lib.wr(DA_HOLD, data_t'(100 + round));
        tb_dpc.u_lib.rd(DA_SEV_LEVEL2, data);
        begin
          @(posedge i_clk);
          check(
              tb_dpc.i_axil_awvalid && tb_dpc.o_axil_awready &&
                tb_dpc.i_axil_wvalid && tb_dpc.o_axil_wready,
              "write taken at the first edge after the release");
          check(tb_dpc.i_axil_arvalid && tb_dpc.o_axil_arready,
                "read taken at the first edge after the release");
        end
      join
      tb_dpc.u_axi.zero_delay = 0;
      check(data == data_t'(RST_LVL2), "read in the first cycle returns the reset value");
      tb_dpc.u_lib.rd_check(DA_HOLD, data_t'(100 + round), "write in the first cycle");
    end
  endtask

endmodule
