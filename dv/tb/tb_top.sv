// =============================================================================
// tb_top.sv : top-level testbench with the power-stage plant
// =============================================================================

module tb;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
  import mrm_bench_pkg::read_seed;
  import mrm_bench_pkg::end_run;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   i_clk = 1'b0;
  logic   i_rst_n;
  longint cycle = 0;

  // The plant keeps its own time at 360 MHz, so the delay unit does not matter.
  // The clock starts low in its declaration, because a time-zero assignment from
  // an unknown or random value is a falling edge that can step the plant once
  // before the first rising edge, with the outputs of an unreset block.
  always #1 i_clk = ~i_clk;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    cycle_now = cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------
  logic            i_axil_awvalid;
  logic            o_axil_awready;
  addr_t           i_axil_awaddr;
  logic  [    2:0] i_axil_awprot;
  logic            i_axil_wvalid;
  logic            o_axil_wready;
  data_t           i_axil_wdata;
  logic  [    3:0] i_axil_wstrb;
  logic            o_axil_bvalid;
  logic            i_axil_bready;
  logic  [    1:0] o_axil_bresp;
  logic            i_axil_arvalid;
  logic            o_axil_arready;
  addr_t           i_axil_araddr;
  logic  [    2:0] i_axil_arprot;
  logic            o_axil_rvalid;
  logic            i_axil_rready;
  data_t           o_axil_rdata;
  logic  [    1:0] o_axil_rresp;
  logic  [NPH-1:0] i_imon_valid;
  imon_t [NPH-1:0] i_imon_data;
  logic            i_verr_valid;
  verr_t           i_verr_data;
  logic            i_vin_valid;
  vin_t            i_vin_data;
  logic  [NPH-1:0] i_phase_ready;
  logic  [NPH-1:0] i_phase_fault;
  pwm_e  [NPH-1:0] o_pwm;
  logic  [NPH-1:0] o_phase_en;
  logic            o_irq;

  mrm_top u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .i_imon_valid  (i_imon_valid),
      .i_imon_data   (i_imon_data),
      .i_verr_valid  (i_verr_valid),
      .i_verr_data   (i_verr_data),
      .i_vin_valid   (i_vin_valid),
      .i_vin_data    (i_vin_data),
      .i_phase_ready (i_phase_ready),
      .i_phase_fault (i_phase_fault),
      .o_pwm         (o_pwm),
      .o_phase_en    (o_phase_en),
      .o_irq         (o_irq)
  );

  // The netlist has no internal signals, so GATE_LEVEL leaves out the checker,
  // the probing tests and the cover points and keeps the port checks
`ifndef GATE_LEVEL
  bind mrm_top mrm_top_checker u_checker (.*);
`endif

  // ---------------------------------------------------------------------------
  // Bus master and tests
  // ---------------------------------------------------------------------------
  mrm_axil_master u_axi (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_awvalid(i_axil_awvalid),
      .i_awready(o_axil_awready),
      .o_awaddr (i_axil_awaddr),
      .o_awprot (i_axil_awprot),
      .o_wvalid (i_axil_wvalid),
      .i_wready (o_axil_wready),
      .o_wdata  (i_axil_wdata),
      .o_wstrb  (i_axil_wstrb),
      .i_bvalid (o_axil_bvalid),
      .o_bready (i_axil_bready),
      .i_bresp  (o_axil_bresp),
      .o_arvalid(i_axil_arvalid),
      .i_arready(o_axil_arready),
      .o_araddr (i_axil_araddr),
      .o_arprot (i_axil_arprot),
      .i_rvalid (o_axil_rvalid),
      .o_rready (i_axil_rready),
      .i_rdata  (o_axil_rdata),
      .i_rresp  (o_axil_rresp)
  );

  mrm_test_lib u_lib (
      .i_clk  (i_clk),
      .o_rst_n(i_rst_n)
  );

`ifndef GATE_LEVEL
  mrm_tests_regs u_regs (.i_clk(i_clk));
`endif

  mrm_tests_loop u_loop (.i_clk(i_clk));

`ifndef GATE_LEVEL
  mrm_tests_hint u_hint (.i_clk(i_clk));

  mrm_tests_protect u_prot (.i_clk(i_clk));
`endif

`ifndef GATE_LEVEL
  mrm_tests_edge u_edge (.i_clk(i_clk));

  mrm_tests_random u_random (.i_clk(i_clk));

  mrm_tests_hint_rules u_rules (.i_clk(i_clk));

  mrm_tests_startup u_start (.i_clk(i_clk));

  mrm_tests_light u_light (.i_clk(i_clk));

  mrm_tests_stuck u_stuck (.i_clk(i_clk));
  mrm_tests_restart u_restart (.i_clk(i_clk));
`endif

  // ---------------------------------------------------------------------------
  // Plant, stepped after each rising edge with the outputs of that cycle
  // ---------------------------------------------------------------------------
  initial begin
    i_imon_valid  = '0;
    i_imon_data   = '0;
    i_verr_valid  = 1'b0;
    i_verr_data   = '0;
    i_vin_valid   = 1'b0;
    i_vin_data    = '0;
    i_phase_ready = '0;
    i_phase_fault = '0;
  end

  always @(negedge i_clk) begin
    int pwm_word;
    int imon_strobes;
    pwm_word = 0;
    for (int p = 0; p < NPH; p++)
    pwm_word |= ((o_pwm[p] === PWM_HIGH) ? 2 : (o_pwm[p] === PWM_LOW) ? 1 : 0) << (2 * p);
    mrm_plant_step(pwm_word, int'(o_phase_en));
    i_phase_ready = NPH'(mrm_plant_ready());
    i_phase_fault = NPH'(mrm_plant_fault());
    i_verr_valid  = mrm_plant_verr_valid() != 0;
    if (i_verr_valid) i_verr_data = verr_t'(mrm_plant_verr_data());
    i_vin_valid = mrm_plant_vin_valid() != 0;
    if (i_vin_valid) i_vin_data = vin_t'(mrm_plant_vin_data());
    imon_strobes = mrm_plant_imon_valid();
    i_imon_valid = NPH'(imon_strobes);
    for (int p = 0; p < NPH; p++)
    if (imon_strobes[p]) i_imon_data[p] = imon_t'(mrm_plant_imon_data(p));
  end

  // ---------------------------------------------------------------------------
  // Test selection, watchdog and summary
  // ---------------------------------------------------------------------------
  string  test_name;
  int     seed;
  longint budget;
  bit     finished = 0;

  function automatic longint default_budget(input string name);
    case (name)
      "regs":         return 200_000;
      "loop_fixed":   return 400_000;
      "static_acc":   return 1_200_000;
      "vin_step":     return 500_000;
      "bank_switch":  return 500_000;
      "coef_commit":  return 500_000;
      "ll_high_load": return 700_000;
      "light_skip":   return 400_000;
      "respace":      return 700_000;
      "oc_truncate":  return 400_000;
      "hint_step":    return 500_000;
      "nohint_step":  return 500_000;
      "sharing":      return 900_000;
      "hint_order":   return 500_000;
      "hint_edge":    return 600_000;
      "hint_log":     return 300_000;
      "hint_late":    return 700_000;
      "hint_wrap":    return 300_000;
      "hint_rampout": return 400_000;
      "shed_fast":    return 300_000;
      "auto_count":   return 500_000;
      "rail_sample":  return 600_000;
      "period_edge":  return 2_500_000;
      "random":       return 2_500_000;
      "hint_tie", "hint_lead", "hint_reserve", "auto_entry": return 1_500_000;
      "fault_oc", "fault_stage", "fault_ready_lost", "fault_wake_timeout",
      "fault_ready_stuck", "fault_ov", "fault_uv", "fault_vin_uv", "fault_no_phase",
      "overload_1mhz", "overload_400khz", "count_change_oc", "shed_fast_path",
      "ramp_in_fault", "ramp_out_fault", "fast_path_oc", "precharge_start",
      "bank_steady_error", "imon_same_cycle", "random_init", "reset_traffic":
      return 300_000;
      "fault_stuck_clear", "fault_stuck_clear_one", "fault_stuck_clear_edge": return 900_000;
      "vin_uv_division": return 100_000;
      "skip_soft_start": return 200_000;
      "startup":           return 8_000_000;
      "overload_recovery": return 400_000;
      "overload_step":     return 600_000;
      "spread_nobal":      return 1_200_000;
      "edge_settings":     return 800_000;
      "fp_release":        return 900_000;
      "skip_add":          return 700_000;
      "skip_two":          return 400_000;
      "restart_open", "restart_handover", "restart_closed", "restart_no_sample": return 500_000;
      default:        return 100_000;
    endcase
  endfunction

  task automatic finish_test();
    if (finished) return;
    finished = 1;
    $display("test %s seed %0d: %0d cycles (%.1f us)", test_name, seed, cycle,
             real'(cycle) / 360.0);
    end_run(test_name);
  endtask

  always @(posedge i_clk) begin
    if (budget > 0 && cycle >= budget) begin
      check(0, $sformatf("watchdog: test %s ran past %0d cycles", test_name, budget));
      finish_test();
    end
  end

  initial begin
    longint budget_us;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    budget = default_budget(test_name);
    if (!read_seed(seed)) finish_test();
    if ($value$plusargs("BUDGET_US=%d", budget_us)) budget = budget_us * 360;
    seed_random(seed);
    mrm_plant_init(seed);
    $display("test %s seed %0d budget %0d cycles", test_name, seed, budget);

    u_lib.set_defaults();
    u_lib.reset_dut(8);
`ifdef GATE_LEVEL
    case (test_name)
      "loop_fixed": u_loop.loop_fixed();
      "static_acc": u_loop.static_acc();
      "vin_step":   u_loop.vin_step();
      default:      check(0, $sformatf("test %s does not run on the netlist", test_name));
    endcase
`else
    case (test_name)
      "regs":         u_regs.run();
      "loop_fixed":   u_loop.loop_fixed();
      "static_acc":   u_loop.static_acc();
      "vin_step":     u_loop.vin_step();
      "bank_switch":  u_loop.bank_switch();
      "coef_commit":  u_loop.coef_commit();
      "ll_high_load": u_loop.ll_high_load();
      "light_skip":   u_loop.light_skip();
      "respace":      u_loop.respace();
      "oc_truncate":  u_loop.oc_truncate();
      "hint_step":    u_hint.load_step(1);
      "nohint_step":  u_hint.load_step(0);
      "sharing":      u_hint.sharing();
      "hint_order":   u_hint.hint_order();
      "hint_edge":    u_hint.hint_edge();
      "hint_log":     u_hint.hint_log();
      "hint_late":    u_hint.hint_late();
      "hint_wrap":    u_hint.hint_wrap();
      "hint_rampout": u_hint.hint_rampout();
      "shed_fast":    u_hint.shed_fast();
      "auto_count":   u_hint.auto_count();
      "rail_sample":  u_edge.rail_sample();
      "period_edge":  u_edge.period_edge();
      "random":       u_random.run();
      "hint_tie":     u_rules.hint_tie();
      "hint_lead":    u_rules.hint_lead();
      "hint_reserve": u_rules.hint_reserve();
      "auto_entry":   u_rules.auto_entry();
      "fp_release":   u_light.fp_release();
      "skip_add":     u_light.skip_add();
      "skip_two":     u_light.skip_two();
      default:
      if (u_prot.own_test(test_name)) u_prot.run(test_name);
      else if (u_start.own_test(test_name)) u_start.run(test_name);
      else if (u_stuck.own_test(test_name)) u_stuck.run(test_name);
      else if (u_restart.own_test(test_name)) u_restart.run(test_name);
      else check(0, $sformatf("unknown test %s", test_name));
    endcase
`endif
    u_lib.wait_cycles(50);
    finish_test();
  end

endmodule
