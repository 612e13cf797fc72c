// =============================================================================
// mrm_tests_stuck.sv : ready-stuck causes cleared while ready is held
// =============================================================================

module mrm_tests_stuck
  import mrm_pkg::*;
  import mrm_reg_pkg::*;
  import mrm_dpi_pkg::*;
  import mrm_tb_pkg::*;
(
    input logic i_clk
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real   CYCLES_PER_US     = 360.0;
  localparam real   VREF_V            = 0.75;
  localparam real   REGULATION_V      = 0.04;
  localparam int    PERIOD            = 360;
  localparam int    STUCK_TICKS       = 1000;
  localparam int    OFF_MIN_TICKS     = 200;
  localparam int    WAKE_TICKS        = 3000;
  localparam int    SAMPLE_CYCLES     = 40;
  localparam int    SS_TIMEOUT        = 16;
  localparam int    SS_STEP           = 64;
  localparam data_t IRQ_CAUSES        = 32'h0000_1F1F;
  localparam data_t CLEAR_ALL         = 32'h0000_001F;

  // The plant's stages wake in 10 us unless told otherwise, which is past a
  // WAKE_TIMEOUT of 3000 ticks (8.3 us), so every stage wakes in 2 us here
  localparam real   WAKE_US           = 2.0;

  // Fields of the Interface Specification
  localparam int    READY_STUCK       = 4;
  localparam int    NO_PHASE          = 3;
  localparam int    LOOP_FIELD_OFF    = 0;
  localparam int    LOOP_FIELD_CLOSED = 3;
  localparam int    STATE_OFF         = 0;
  localparam int    STATE_ON          = 3;
  localparam int    STATE_OFF_WAIT    = 5;

  // Ready reaches the block at the falling edge, so the first synchronizer flop
  // takes it at the next rising edge and synchronized ready follows SYNC_FLOPS
  // cycles after the cycle in which the port is first seen low
  localparam int    SYNC_FLOPS        = 2;

  // Soft start counts every accepted sample from the cycle the loop leaves OFF,
  // WAIT included, so the loop is CLOSED, or SS_TIMEOUT has stopped the rail,
  // within SS_TIMEOUT x 256 samples of RAIL_EN (455 us at SS_TIMEOUT 16)
  localparam real   START_US          = real'(SS_TIMEOUT * 256 * SAMPLE_CYCLES) / CYCLES_PER_US
                                        + 2.0;

  // A woken phase is ready within WAKE_TIMEOUT and ON after 8 of its period
  // starts. The rest is margin for the status reads.
  localparam real   RETURN_US         = real'(WAKE_TICKS + 10 * PERIOD) / CYCLES_PER_US + 5.0;

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  function automatic bit own_test(input string name);
    case (name)
      "fault_stuck_clear", "fault_stuck_clear_one", "fault_stuck_clear_edge": return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint now();
    return tb.cycle;
  endfunction

  function automatic addr_t cause_addr(input int p);
    return A_PHASE_CAUSE_BASE + addr_t'(4 * p);
  endfunction

  function automatic addr_t status_addr(input int p);
    return A_PHASE_STATUS_BASE + addr_t'(4 * p);
  endfunction

  // ---------------------------------------------------------------------------
  // Cause, report and ready of one phase, cycle by cycle
  // ---------------------------------------------------------------------------
  // The bus gives no cycle in which a W1C takes effect. A clear takes effect in
  // the cycle whose edge it shares with a report made in that cycle, so a clear
  // that meets no report reads clear in the next cycle. settle is the count of
  // cycles from the write request at the register file to that cycle, measured
  // on the first clear of the edge test and then checked on every clear that
  // meets no report.
  int     watched = 0;
  bit     armed = 0;
  longint armed_at = -1;
  longint write_at = -1;
  bit     write_clears = 0;
  longint ready_low_at = -1;
  longint sync_low_at = -1;
  longint report_last_at = -1;
  longint report_cycles = 0;
  longint clear_at = -1;
  longint relatch_at = -1;
  longint settle = -1;

  // Held conditions while the port still has ready high
  bit             holding = 0;
  bit             hold_irq = 0;
  bit             hold_enables = 0;
  logic [NPH-1:0] hold_usable = '0;
  logic [NPH-1:0] hold_enabled = '0;
  longint         hold_cycles = 0;
  longint         hold_errors = 0;

  function automatic bit cause_write(input int p);
    addr_t target;
    target = cause_addr(p);
    return tb.u_dut.wr_req && tb.u_dut.wr_addr[ADDR_W-1:2] == target[ADDR_W-1:2] &&
        tb.u_dut.wr_strb[0];
  endfunction

  always @(posedge i_clk) begin : cause_watch
    logic [PHASE_CAUSE_W-1:0] cause;
    logic [NPH-1:0] others;
    bit report;
    string wrong;
    if (armed) begin
      cause  = tb.u_prot.phase_cause_of(watched);
      report = tb.u_dut.evt_ready_stuck[watched];
      others = ~(NPH'(1) << watched);
      if (armed_at < 0) armed_at = now();
      if (write_at < 0 && cause_write(watched)) begin
        write_at     = now();
        write_clears = tb.u_dut.wr_data[READY_STUCK];
      end
      if (ready_low_at < 0 && !tb.i_phase_ready[watched]) ready_low_at = now();
      if (sync_low_at < 0 && !tb.u_dut.ready_sync[watched]) sync_low_at = now();
      if (report) begin
        report_cycles++;
        report_last_at = now();
      end
      if (clear_at < 0 && !cause[READY_STUCK]) clear_at = now();
      if (clear_at >= 0 && relatch_at < 0 && cause[READY_STUCK]) relatch_at = now();

      if (holding && ready_low_at < 0) begin
        hold_cycles++;
        wrong = "";
        if (!cause[READY_STUCK]) wrong = {wrong, " cause clear"};
        if (!report) wrong = {wrong, " no report"};
        if (tb.u_dut.usable != hold_usable)
          wrong = {wrong, $sformatf(" usable 0x%02h", tb.u_dut.usable)};
        if (hold_irq && tb.o_irq !== 1'b1) wrong = {wrong, " o_irq low"};
        if (hold_enables && (tb.o_phase_en & others) != hold_enabled)
          wrong = {wrong, $sformatf(" enables 0x%02h", tb.o_phase_en)};
        if (wrong != "") begin
          hold_errors++;
          if (hold_errors <= 5)
            note($sformatf("hold: phase %0d with ready held:%s", watched, wrong));
        end
      end
    end
  end

  task automatic arm(input int p);
    watched        = p;
    armed_at       = -1;
    write_at       = -1;
    write_clears   = 0;
    ready_low_at   = -1;
    sync_low_at    = -1;
    report_last_at = -1;
    report_cycles  = 0;
    clear_at       = -1;
    relatch_at     = -1;
    armed          = 1;
  endtask

  task automatic hold_start(input logic [NPH-1:0] usable, input bit enables,
                            input logic [NPH-1:0] enabled);
    hold_usable  = usable;
    hold_enables = enables;
    hold_enabled = enabled;
    hold_irq     = 1;
    hold_cycles  = 0;
    hold_errors  = 0;
    holding      = 1;
  endtask

  task automatic hold_stop(input string what);
    holding = 0;
    $display("%s: phase %0d checked %0d cycles with ready held, %0d errors", what, watched,
             hold_cycles, hold_errors);
    check(hold_cycles > 0, $sformatf("%s: the hold check of phase %0d never ran", what, watched));
    check(hold_errors == 0, $sformatf(
          "%s: cause, report, usable set, enables or o_irq of phase %0d wrong in %0d cycles with ready held",
          what, watched, hold_errors));
  endtask

  // Report in every armed cycle up to the first with synchronized ready low
  task automatic check_fall(input string what, output longint fall);
    fall = -1;
    check(ready_low_at >= 0, $sformatf("%s: ready of phase %0d never fell", what, watched));
    if (ready_low_at < 0) return;
    fall = ready_low_at + SYNC_FLOPS;
    check(sync_low_at == fall, $sformatf(
          "%s: synchronized ready of phase %0d low %0d cycles after the port, expected %0d", what,
          watched, sync_low_at - ready_low_at, SYNC_FLOPS));
    check(report_last_at == fall && report_cycles == fall - armed_at + 1, $sformatf(
          "%s: ready stuck of phase %0d reported in %0d cycles, last at %0d, expected every cycle from %0d to %0d",
          what, watched, report_cycles, report_last_at, armed_at, fall));
  endtask

  // ---------------------------------------------------------------------------
  // Outputs of a phase whose stage holds ready
  // ---------------------------------------------------------------------------
  int          guard_phase = 0;
  bit          guard_on = 0;
  int unsigned guard_cycles = 0;
  int unsigned guard_errors = 0;

  always @(posedge i_clk) begin : stuck_guard
    if (guard_on) begin
      guard_cycles++;
      if (tb.o_phase_en[guard_phase] || tb.o_pwm[guard_phase] != PWM_TRI) begin
        guard_errors++;
        if (guard_errors <= 5)
          note($sformatf(
               "guard: phase %0d en %b pwm %0d while its stage holds ready",
               guard_phase,
               tb.o_phase_en[guard_phase],
               tb.o_pwm[guard_phase]
               ));
      end
    end
  end

  task automatic guard_start(input int p);
    guard_phase  = p;
    guard_cycles = 0;
    guard_errors = 0;
    guard_on     = 1;
  endtask

  task automatic guard_stop(input string what);
    guard_on = 0;
    $display("%s: phase %0d watched %0d cycles with ready held, %0d output errors", what,
             guard_phase, guard_cycles, guard_errors);
    check(guard_cycles > 0, $sformatf("%s: the guard of phase %0d never ran", what, guard_phase));
    check(guard_errors == 0, $sformatf(
          "%s: phase %0d enabled or driven %0d times with ready held", what, guard_phase,
          guard_errors));
  endtask

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------
  task automatic set_up(input int count, input logic [NPH-1:0] populated, input real load,
                        output bit ok);
    tb.u_prot.prepare(count, populated);
    for (int q = 0; q < NPH; q++) mrm_plant_set($sformatf("wake_us%0d", q), WAKE_US);
    mrm_plant_set("verr_period", real'(SAMPLE_CYCLES));
    tb.u_lib.configure();
    tb.u_lib.wr(A_STUCK_TIMEOUT, STUCK_TICKS);
    tb.u_lib.wr(A_OFF_MIN, OFF_MIN_TICKS);
    tb.u_lib.wr(A_WAKE_TIMEOUT, WAKE_TICKS);
    tb.u_lib.wr(A_SS_STEP, data_t'((SS_TIMEOUT << 16) | SS_STEP));
    tb.u_prot.rail_on(ok);
    if (!ok) return;
    tb.u_lib.set_load(load, 20.0, 1);
    tb.u_lib.wait_us(20.0);
    tb.u_prot.set_irq_en(IRQ_CAUSES);
  endtask

  // Loop CLOSED with exactly the given phases switching, from STATUS
  task automatic wait_switching(input logic [NPH-1:0] mask, input real timeout_us,
                                output bit ok, output longint at);
    data_t  data;
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    at = -1;
    while (!ok && now() < deadline) begin
      tb.u_lib.rd(A_STATUS, data);
      ok = data[1:0] == 2'(LOOP_FIELD_CLOSED) && data[31:24] == mask &&
          int'(data[11:8]) == $countones(mask);
      if (ok) at = now();
      else tb.u_lib.wait_cycles(100);
    end
  endtask

  // PHASE_STATUS state of one phase
  task automatic wait_phase_state(input int p, input int state, input real timeout_us,
                                  output bit ok, output longint at);
    data_t  data;
    longint deadline;
    deadline = now() + longint'(timeout_us * CYCLES_PER_US);
    ok = 0;
    at = -1;
    while (!ok && now() < deadline) begin
      tb.u_lib.rd(status_addr(p), data);
      ok = int'(data[2:0]) == state;
      if (ok) at = now();
      else tb.u_lib.wait_cycles(100);
    end
  endtask

  task automatic check_status(input string what, input logic [NPH-1:0] usable, input int target);
    data_t data;
    tb.u_lib.rd(A_STATUS, data);
    check(data[23:16] == usable, $sformatf(
          "%s: usable mask 0x%02h, expected 0x%02h (STATUS 0x%08h)", what, data[23:16], usable,
          data));
    check(int'(data[15:12]) == target, $sformatf(
          "%s: target count %0d, expected %0d (STATUS 0x%08h)", what, data[15:12], target, data));
  endtask

  task automatic check_phase(input string what, input int p, input int state, input bit ready,
                             input bit usable);
    data_t data;
    tb.u_lib.rd(status_addr(p), data);
    check(int'(data[2:0]) == state && !data[8] && data[9] == ready && data[10] == usable,
          $sformatf(
          "%s: PHASE_STATUS[%0d] 0x%08h, expected state %0d, enable 0, ready %b, usable %b",
          what,
          p,
          data,
          state,
          ready,
          usable
          ));
  endtask

  // Enable falls, and STUCK_TIMEOUT ticks later READY_STUCK latches
  task automatic wait_first_report(input string what, input int p, output bit ok);
    longint latch_at;
    longint waited;
    tb.u_prot.wait_cause(0, p, READY_STUCK, 40.0, latch_at);
    ok = latch_at >= 0;
    if (!ok) return;
    waited = latch_at - tb.u_prot.en_fall_at[p];
    $display("%s: READY_STUCK of phase %0d %0d cycles after its enable fell (STUCK_TIMEOUT %0d)",
             what, p, waited, STUCK_TICKS);
    check(waited >= STUCK_TICKS && waited <= STUCK_TICKS + 3, $sformatf(
          "%s: READY_STUCK %0d cycles after the enable fell, expected %0d", what, waited,
          STUCK_TICKS));
    check(tb.i_phase_ready[p], $sformatf("%s: ready of phase %0d low at the report", what, p));
  endtask

  // Rail stopped with the stage of phase p holding ready, up to its first report
  task automatic stop_held(input string what, input int p, output bit ok);
    mrm_plant_set($sformatf("ready_stuck%0d", p), 1.0);
    tb.u_prot.write_rail_en(0);
    tb.u_lib.wait_cycles(4);
    check(tb.o_phase_en == '0, $sformatf("%s: enables 0x%02h after RAIL_EN cleared", what,
                                         tb.o_phase_en));
    guard_start(p);
    wait_first_report(what, p, ok);
    if (!ok) return;
    tb.u_lib.wait_cycles(8);
    check_reported($sformatf("%s first report", what), p);
  endtask

  // READY_STUCK alone on phase p, reported on o_irq and in IRQ_STATUS
  task automatic check_reported(input string what, input int p, input data_t rail = '0);
    tb.u_lib.rd_check(cause_addr(p), data_t'(1 << READY_STUCK), 32'hFFFF_FFFF, $sformatf(
                      "%s: PHASE_CAUSE[%0d]", what, p));
    for (int q = 0; q < NPH; q++)
      if (q != p)
        tb.u_lib.rd_check(cause_addr(q), 32'h0, 32'hFFFF_FFFF, $sformatf(
                          "%s: PHASE_CAUSE[%0d]", what, q));
    tb.u_lib.rd_check(A_IRQ_STATUS, data_t'(1 << (IRQ_PHASE_LSB + p)) | rail, 32'h0000_FF1F,
                      $sformatf("%s: IRQ_STATUS", what));
    check(tb.o_irq === 1'b1, $sformatf("%s: o_irq low with READY_STUCK set and IRQ_EN 0x%05h",
                                       what, IRQ_CAUSES));
  endtask

  // W1C of every cause of phase p while its stage holds ready
  task automatic clear_held(input string what, input int p, input logic [NPH-1:0] usable,
                            input int target);
    data_t data;
    check(tb.i_phase_ready[p], $sformatf("%s: ready of phase %0d low before the clear", what, p));
    arm(p);
    hold_start(usable, 0, '0);
    tb.u_lib.wr(cause_addr(p), CLEAR_ALL);
    check(write_at >= 0 && write_clears, $sformatf(
          "%s: W1C of PHASE_CAUSE[%0d] never reached the register file", what, p));

    // Reads straight after the write
    for (int k = 0; k < 4; k++) begin
      tb.u_lib.rd_check(cause_addr(p), data_t'(1 << READY_STUCK), 32'hFFFF_FFFF, $sformatf(
                        "%s: PHASE_CAUSE[%0d] read %0d after the W1C", what, p, k));
      tb.u_lib.rd(status_addr(p), data);
      check(!data[10], $sformatf("%s: PHASE_STATUS[%0d] 0x%08h usable after the W1C", what, p,
                                 data));
      tb.u_lib.rd(A_STATUS, data);
      check(data[23:16] == usable && int'(data[15:12]) == target, $sformatf(
            "%s: STATUS 0x%08h after the W1C, expected usable mask 0x%02h and target count %0d",
            what, data, usable, target));
    end
    check(clear_at < 0, $sformatf(
          "%s: READY_STUCK of phase %0d read clear %0d cycles after the W1C request", what, p,
          clear_at - write_at));
    check(ready_low_at < 0, $sformatf("%s: ready of phase %0d fell during the clear", what, p));

    // Interrupt held until its enable is cleared
    hold_irq = 0;
    tb.u_prot.set_irq_en(IRQ_CAUSES & ~data_t'(1 << (IRQ_PHASE_LSB + READY_STUCK)));
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b0, $sformatf("%s: o_irq high with the READY_STUCK enable cleared", what));
    tb.u_prot.set_irq_en(IRQ_CAUSES);
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b1, $sformatf("%s: o_irq low with the READY_STUCK enable set again", what));
    hold_irq = 1;
  endtask

  // W1C with ready low, which nothing can meet
  task automatic clear_low(input string what, input int p, output longint write_cycle);
    arm(p);
    tb.u_lib.wr(cause_addr(p), CLEAR_ALL);
    tb.u_lib.wait_us(2.0);
    armed = 0;
    write_cycle = write_at;
    check(write_at >= 0 && write_clears, $sformatf(
          "%s: W1C of PHASE_CAUSE[%0d] with ready low never reached the register file", what, p));
    check(clear_at > write_at && relatch_at < 0, $sformatf(
          "%s: READY_STUCK of phase %0d read clear at %0d and set again at %0d after a W1C at %0d with ready low",
          what, p, clear_at, relatch_at, write_at));
    if (settle >= 0)
      check(clear_at == write_at + settle + 1, $sformatf(
            "%s: READY_STUCK of phase %0d read clear %0d cycles after the write request, expected %0d",
            what, p, clear_at - write_at, settle + 1));
    check(report_cycles == 0, $sformatf(
          "%s: ready stuck of phase %0d reported in %0d cycles with ready low", what, p,
          report_cycles));
  endtask

  // Stage lets ready fall, the report ends, and the cause is cleared
  task automatic release_and_clear(input string what, input int p, output longint clear_cycle);
    longint fall;
    hold_stop(what);
    mrm_plant_set($sformatf("ready_stuck%0d", p), 0.0);
    tb.u_lib.wait_us(2.0);
    armed = 0;
    check(!tb.i_phase_ready[p], $sformatf("%s: ready of phase %0d still high", what, p));
    check_fall(what, fall);
    check(clear_at < 0, $sformatf(
          "%s: READY_STUCK of phase %0d read clear in cycle %0d, with no clear since the held W1C",
          what, p, clear_at));
    tb.u_lib.rd_check(cause_addr(p), data_t'(1 << READY_STUCK), 32'hFFFF_FFFF, $sformatf(
                      "%s: PHASE_CAUSE[%0d] after ready fell", what, p));
    clear_low(what, p, clear_cycle);
    tb.u_lib.rd_check(cause_addr(p), 32'h0, 32'hFFFF_FFFF, $sformatf(
                      "%s: PHASE_CAUSE[%0d] after the clear with ready low", what, p));
  endtask

  // ---------------------------------------------------------------------------
  // fault_stuck_clear: eight phases, one stage holds ready after the rail stops
  // ---------------------------------------------------------------------------
  localparam real LOAD_A = 30.0;

  task automatic stuck_clear();
    bit ok;
    int p;
    logic [NPH-1:0] others;
    longint start;
    longint closed_at;
    longint clear_cycle;
    longint back_at;
    data_t data;

    p = int'(random_below(NPH));
    others = ~(NPH'(1) << p);
    note($sformatf("stuck_clear: phase %0d holds ready", p));
    set_up(8, '1, LOAD_A, ok);
    if (!ok) return;

    stop_held("stuck_clear", p, ok);
    if (!ok) return;
    check_phase("stuck_clear first report", p, STATE_OFF_WAIT, 1, 0);
    check_status("stuck_clear first report", others, NPH - 1);

    // Clear while ready is held
    clear_held("stuck_clear", p, others, NPH - 1);
    check_reported("stuck_clear after the clear", p);
    check_phase("stuck_clear after the clear", p, STATE_OFF_WAIT, 1, 0);
    check_status("stuck_clear after the clear", others, NPH - 1);

    // Restart on the seven others
    tb.u_prot.discharge();
    start = now();
    tb.u_prot.write_rail_en(1);
    wait_switching(others, START_US, ok, closed_at);
    check(ok, $sformatf("stuck_clear: loop not CLOSED on phases 0x%02h within %.0f us of RAIL_EN",
                        others, START_US));
    if (!ok) begin
      tb.u_lib.dump_status();
      return;
    end
    $display("stuck_clear: CLOSED on 0x%02h %.1f us after RAIL_EN (bound %.0f us)", others,
             real'(closed_at - start) / CYCLES_PER_US, START_US);
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hFFFF_FFFF,
                      "stuck_clear: RAIL_CAUSE after the start");
    check_reported("stuck_clear after the start", p);
    check_status("stuck_clear after the start", others, NPH - 1);
    tb.u_prot.check_spacing("stuck_clear", others);
    tb.u_lib.set_load(LOAD_A, 20.0, 1);
    tb.u_lib.wait_us(20.0);
    tb.u_lib.meas_start();
    tb.u_lib.wait_us(20.0);
    tb.u_prot.vout_window("stuck_clear: seven phases", VREF_V - REGULATION_V,
                          VREF_V + REGULATION_V);

    // Ready released and cleared, phase p woken again
    guard_stop("stuck_clear");
    release_and_clear("stuck_clear", p, clear_cycle);
    check(tb.o_irq === 1'b0, "stuck_clear: o_irq high after the last clear");
    wait_phase_state(p, STATE_ON, RETURN_US, ok, back_at);
    check(ok, $sformatf("stuck_clear: phase %0d not ON within %.1f us of the clear", p, RETURN_US
          ));
    check(tb.u_prot.en_rise_at[p] > clear_cycle, $sformatf(
          "stuck_clear: enable of phase %0d did not rise after the clear", p));
    if (ok)
      $display("stuck_clear: phase %0d ON %.1f us after its clear, enable high %0d cycles after it",
               p, real'(back_at - clear_cycle) / CYCLES_PER_US,
               tb.u_prot.en_rise_at[p] - clear_cycle);
    wait_switching('1, 1.0, ok, back_at);
    check(ok, "stuck_clear: eight phases not switching in CLOSED after the return");
    check_status("stuck_clear return", '1, NPH);
    tb.u_lib.rd(status_addr(p), data);
    check(data[10] && data[8], $sformatf("stuck_clear: PHASE_STATUS[%0d] 0x%08h at the end", p,
                                          data));
    tb.u_prot.check_spacing("stuck_clear return", '1);
    tb.u_lib.check_no_fault("end of stuck_clear");
    tb.u_prot.report_monitors("stuck_clear");
  endtask

  // ---------------------------------------------------------------------------
  // fault_stuck_clear_one: the only populated phase holds ready
  // ---------------------------------------------------------------------------
  localparam real ONE_LOAD_A = 20.0;

  task automatic stuck_clear_one();
    bit ok;
    int p;
    longint latch_at;
    longint write_at;
    longint clear_cycle;
    data_t data;

    p = int'(random_below(NPH));
    note($sformatf("stuck_clear_one: phase %0d alone, holds ready", p));
    set_up(1, NPH'(1) << p, ONE_LOAD_A, ok);
    if (!ok) return;

    // Rail stopped, no rail cause while RAIL_EN is clear
    stop_held("stuck_clear_one", p, ok);
    if (!ok) return;
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hFFFF_FFFF,
                      "stuck_clear_one: RAIL_CAUSE with RAIL_EN clear");
    check_status("stuck_clear_one first report", '0, 0);

    // Clear while ready is held
    clear_held("stuck_clear_one", p, '0, 0);
    check_reported("stuck_clear_one after the clear", p);
    check_phase("stuck_clear_one after the clear", p, STATE_OFF_WAIT, 1, 0);
    check_status("stuck_clear_one after the clear", '0, 0);

    // RAIL_EN with the usable set empty
    tb.u_prot.discharge();
    write_at = now();
    tb.u_prot.write_rail_en(1);
    tb.u_prot.wait_cause(1, 0, NO_PHASE, 2.0, latch_at);
    if (latch_at < 0) begin
      tb.u_lib.dump_status();
      return;
    end
    $display("stuck_clear_one: NO_PHASE %0d cycles after the RAIL_EN write began",
             latch_at - write_at);
    tb.u_lib.wait_cycles(8);
    tb.u_lib.rd_check(A_RAIL_CAUSE, data_t'(1 << NO_PHASE), 32'hFFFF_FFFF,
                      "stuck_clear_one: RAIL_CAUSE after RAIL_EN");
    tb.u_lib.rd_check(A_CTRL, 32'h0, 32'h1, "stuck_clear_one: RAIL_EN after NO_PHASE");
    tb.u_lib.rd(A_STATUS, data);
    check(int'(data[1:0]) == LOOP_FIELD_OFF, $sformatf(
          "stuck_clear_one: loop state %0d after NO_PHASE", data[1:0]));
    check(tb.o_irq === 1'b1, "stuck_clear_one: o_irq low after NO_PHASE");
    check(tb.o_pwm == '0 && tb.o_phase_en == '0, $sformatf(
          "stuck_clear_one: pwm 0x%04h en 0x%02h after NO_PHASE", tb.o_pwm, tb.o_phase_en));
    check_reported("stuck_clear_one after NO_PHASE", p, data_t'(1 << NO_PHASE));

    // Ready released, both causes cleared, rail back on phase p
    guard_stop("stuck_clear_one");
    release_and_clear("stuck_clear_one", p, clear_cycle);
    tb.u_lib.wr(A_RAIL_CAUSE, data_t'(1 << NO_PHASE));
    tb.u_lib.rd_check(A_RAIL_CAUSE, 32'h0, 32'hFFFF_FFFF, "stuck_clear_one: RAIL_CAUSE after W1C");
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b0, "stuck_clear_one: o_irq high after both clears");
    tb.u_prot.rail_on(ok);
    if (!ok) return;
    tb.u_lib.rd(A_STATUS, data);
    check(data[31:24] == (NPH'(1) << p) && data[23:16] == (NPH'(1) << p), $sformatf(
          "stuck_clear_one: STATUS 0x%08h after the restart", data));
    tb.u_lib.check_no_fault("end of stuck_clear_one");
    tb.u_prot.report_monitors("stuck_clear_one");
  endtask

  // ---------------------------------------------------------------------------
  // fault_stuck_clear_edge: clear and ready fall a few cycles apart
  // ---------------------------------------------------------------------------
  // Phase 3 is the highest rank of four, so that N_CFG 3 sheds it. An offset is
  // the cycle in which the clear takes effect less the first cycle with
  // synchronized ready low, the cycle of the last report. The cause must stay
  // set up to offset 0, and from offset 1 read clear in the next cycle.
  localparam int             EDGE_PHASE           = 3;
  localparam int             N_EDGE               = 7;
  localparam int             EDGE_OFFSETS[N_EDGE] = '{-24, -2, -1, 0, 1, 2, 24};
  localparam logic [NPH-1:0] EDGE_OTHERS          = 'h07;
  localparam data_t          CFG_FOUR             = 32'h0000_0F14;
  localparam data_t          CFG_THREE            = 32'h0000_0F13;

  // The plant steps at the falling edge after a release at a rising edge, so
  // synchronized ready is first low SYNC_FLOPS + 1 cycles after the release
  localparam int             RELEASE_TO_FALL      = 1 + SYNC_FLOPS;

  // Phase shed with its stage holding ready, until the report comes
  task automatic shed_stuck(input string what, input int p, output bit ok);
    mrm_plant_set($sformatf("ready_stuck%0d", p), 1.0);
    tb.u_lib.wr(A_PHASE_CFG, CFG_THREE);
    wait_first_report(what, p, ok);
  endtask

  task automatic wake(input string what, input int p, output bit ok);
    longint back_at;
    tb.u_lib.wr(A_PHASE_CFG, CFG_FOUR);
    wait_phase_state(p, STATE_ON, RETURN_US, ok, back_at);
    check(ok, $sformatf("%s: phase %0d not ON within %.1f us", what, p, RETURN_US));
    if (ok) wait_switching(4'hF, 1.0, ok, back_at);
    check(ok, $sformatf("%s: four phases not switching in CLOSED", what));
    if (!ok) tb.u_lib.dump_status();
  endtask

  // Cycles from the start of a zero-delay write to the cycle in which it takes
  // effect, from a clear made once ready is low
  task automatic measure_lag(input int p, output longint lag, output bit ok);
    longint start;
    string what;
    what = "stuck_clear_edge lag";
    lag = -1;
    shed_stuck(what, p, ok);
    if (!ok) return;
    mrm_plant_set($sformatf("ready_stuck%0d", p), 0.0);
    tb.u_lib.wait_us(1.0);
    tb.u_lib.rd_check(cause_addr(p), data_t'(1 << READY_STUCK), 32'hFFFF_FFFF, $sformatf(
                      "%s: PHASE_CAUSE[%0d] after ready fell", what, p));

    tb.u_axi.zero_delay = 1;
    arm(p);
    @(posedge i_clk);
    start = now();
    tb.u_lib.wr(cause_addr(p), CLEAR_ALL);
    tb.u_axi.zero_delay = 0;
    tb.u_lib.wait_cycles(8);
    armed = 0;
    ok = write_at >= 0 && write_clears && clear_at > write_at && relatch_at < 0 &&
        report_cycles == 0;
    check(ok, $sformatf(
          "%s: W1C request at %0d, READY_STUCK clear at %0d and set again at %0d, %0d reports",
          what, write_at, clear_at, relatch_at, report_cycles));
    if (!ok) return;
    settle = clear_at - 1 - write_at;
    lag = clear_at - 1 - start;
    $display(
        "%s: a zero-delay write takes effect %0d cycles after its start, %0d after its request and %0d after the edge that accepts it",
        what, lag, settle, clear_at - 1 - ((tb.u_axi.aw_cycle > tb.u_axi.w_cycle) ?
                                           tb.u_axi.aw_cycle : tb.u_axi.w_cycle));
    wake(what, p, ok);
  endtask

  task automatic timed_clear(input int p, input int offset, input longint lag);
    longint lead;
    tb.u_axi.zero_delay = 1;
    @(posedge i_clk);
    lead = offset + RELEASE_TO_FALL - lag;
    if (lead >= 0) begin
      mrm_plant_set($sformatf("ready_stuck%0d", p), 0.0);
      tb.u_lib.wait_cycles(lead);
      tb.u_lib.wr(cause_addr(p), CLEAR_ALL);
    end else begin
      fork
        tb.u_lib.wr(cause_addr(p), CLEAR_ALL);
        begin
          tb.u_lib.wait_cycles(-lead);
          mrm_plant_set($sformatf("ready_stuck%0d", p), 0.0);
        end
      join
    end
    tb.u_axi.zero_delay = 0;
    tb.u_lib.wait_cycles(40);
  endtask

  task automatic edge_trial(input int offset, input longint lag, output bit ok);
    int p;
    longint fall;
    longint effect;
    longint reached;
    longint write_cycle;
    string what;

    p = EDGE_PHASE;
    what = $sformatf("stuck_clear_edge %0d", offset);

    shed_stuck(what, p, ok);
    if (!ok) return;
    guard_start(p);
    tb.u_lib.wait_us(1.0);
    check_phase(what, p, STATE_OFF_WAIT, 1, 0);
    check_status(what, EDGE_OTHERS, 3);

    // Clear and fall, with the others switching throughout
    arm(p);
    hold_start(EDGE_OTHERS, 1, EDGE_OTHERS);
    tb.u_lib.wait_cycles(20);
    timed_clear(p, offset, lag);
    armed = 0;
    guard_stop(what);
    hold_stop(what);
    check(write_at >= 0 && write_clears && ready_low_at >= 0, $sformatf(
          "%s: write request at %0d, ready low at %0d", what, write_at, ready_low_at));
    if (write_at < 0 || !write_clears || ready_low_at < 0) begin
      ok = 0;
      return;
    end
    check_fall(what, fall);
    effect  = write_at + settle;
    reached = effect - fall;
    $display("%s: clear took effect %0d cycles from the first cycle with synchronized ready low: %s",
             what, reached, (clear_at < 0) ? "READY_STUCK stays set" : $sformatf(
             "READY_STUCK clear %0d cycles after the clear took effect", clear_at - effect));
    check(reached == offset, $sformatf("%s: offset %0d reached instead", what, reached));
    if (reached <= 0)
      check(clear_at < 0, $sformatf(
            "%s: READY_STUCK read clear %0d cycles after the last report, which it met %0d cycles after the clear",
            what, clear_at - fall, -reached));
    else
      check(clear_at == effect + 1 && relatch_at < 0, $sformatf(
            "%s: READY_STUCK read clear at %0d and set again at %0d, clear at %0d, last report at %0d",
            what, clear_at, relatch_at, effect, fall));

    // A cause that stayed set is cleared once ready is low
    tb.u_lib.wait_us(1.0);
    if (reached <= 0) begin
      tb.u_lib.rd_check(cause_addr(p), data_t'(1 << READY_STUCK), 32'hFFFF_FFFF, $sformatf(
                        "%s: PHASE_CAUSE[%0d] after ready fell", what, p));
      check_phase(what, p, STATE_OFF, 0, 0);
      check_status(what, EDGE_OTHERS, 3);
      check(tb.o_irq === 1'b1, $sformatf("%s: o_irq low with READY_STUCK set", what));
      clear_low(what, p, write_cycle);
    end
    tb.u_lib.wait_cycles(3);
    check(tb.o_irq === 1'b0, $sformatf("%s: o_irq high after READY_STUCK was cleared", what));
    tb.u_lib.rd_check(cause_addr(p), 32'h0, 32'hFFFF_FFFF, $sformatf(
                      "%s: PHASE_CAUSE[%0d] before the wake", what, p));
    check_phase(what, p, STATE_OFF, 0, 1);
    check_status(what, 'h0F, 3);

    wake(what, p, ok);
    if (ok) tb.u_lib.wait_us(5.0);
  endtask

  task automatic stuck_clear_edge();
    bit ok;
    longint lag;

    set_up(4, 'h0F, LOAD_A, ok);
    if (!ok) return;
    measure_lag(EDGE_PHASE, lag, ok);
    if (!ok) return;
    for (int k = 0; k < N_EDGE; k++) begin
      edge_trial(EDGE_OFFSETS[k], lag, ok);
      if (!ok) return;
    end
    tb.u_prot.check_spacing("stuck_clear_edge", 4'hF);
    tb.u_lib.check_no_fault("end of stuck_clear_edge");
    tb.u_prot.report_monitors("stuck_clear_edge");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run(input string name);
    // The protection monitors check causes, faulted outputs and o_irq here too
    tb.u_prot.watch = 1;
    case (name)
      "fault_stuck_clear":      stuck_clear();
      "fault_stuck_clear_one":  stuck_clear_one();
      "fault_stuck_clear_edge": stuck_clear_edge();
      default:                  check(0, $sformatf("unknown ready-stuck test %s", name));
    endcase
  endtask

endmodule
