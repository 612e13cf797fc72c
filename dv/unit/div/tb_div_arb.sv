// =============================================================================
// tb_div_arb.sv : unit testbench of the divider clients
// =============================================================================

module tb_div_arb;

  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  localparam int QUIET = 80;
  localparam int MAX_WAIT = 70;
  localparam int SOAK_WAIT = 200;
  localparam int SOAK_CYCLES = 40_000;
  localparam longint unsigned SEED = 64'h4D52_4D31_0000_0A4B;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  cfg_t              cfg;
  logic              vinf_valid;
  vinf_t             vinf;
  logic              vin_uv;
  logic              itot_valid;
  itot_t             itot;
  logic   [N8_W-1:0] n8;
  logic              ff_valid;
  ff_t               ff;
  logic              ff_stale;
  logic              share_valid;
  share_t            share;
  logic              rv_valid;
  rv_t               rv;
  logic              rv_ok;

  initial clk = 1'b0;
  always #1 clk = !clk;

  mrm_div_arb u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_vinf_valid (vinf_valid),
      .i_vinf       (vinf),
      .i_vin_uv     (vin_uv),
      .i_itot_valid (itot_valid),
      .i_itot       (itot),
      .i_n8         (n8),
      .o_ff_valid   (ff_valid),
      .o_ff         (ff),
      .o_ff_stale   (ff_stale),
      .o_share_valid(share_valid),
      .o_share      (share),
      .o_rv_valid   (rv_valid),
      .o_rv         (rv),
      .o_rv_ok      (rv_ok)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  // A result that a flag would discard is returned as -1
  function automatic longint ref_div(input longint unsigned a, input longint unsigned d);
    longint unsigned q;
    longint unsigned r;
    if (d == 0) begin
      return -1;
    end
    q = a / d;
    r = a % d;
    q = q + ((2 * r >= d) ? 1 : 0);
    return (q >= (64'd1 << DIV_Q_W)) ? -1 : longint'(q);
  endfunction

  function automatic longint ref_ff(input longint vref, input longint vin);
    return ref_div(vref << FF_DVD_SHIFT, vin);
  endfunction

  function automatic longint ref_share(input longint current, input longint weight);
    return ref_div(((current < 0) ? 64'd0 : current) << 3, weight);
  endfunction

  function automatic longint ref_rcp(input longint vref);
    return ref_div(RCP_DIVIDEND, vref);
  endfunction

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  typedef struct {
    int     cycle;
    longint value;
  } event_t;

  int              passed = 0;
  int              failed = 0;
  int              cycle;
  event_t          ff_seen    [$];
  event_t          share_seen [$];
  event_t          rv_seen    [$];
  longint unsigned rng = SEED;

  function automatic longint unsigned next_rand();
    longint unsigned z;
    rng = rng + 64'h9E37_79B9_7F4A_7C15;
    z   = rng;
    z   = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z   = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  // Samples at the rising edge, where inputs driven at the falling edge and
  // registered outputs are both stable. Stale must follow Vin UV of the cycle
  // before, fall only with a new FF, and held values change only with their
  // strobe. Every RV must be the reciprocal of a recent VREF, and rv_ok must
  // say whether the newest RV, one strobed in the cycle before included, was
  // computed from the VREF of the cycle before.
  localparam int VREF_KEPT = 8;

  logic   uv_before;
  logic   stale_before;
  ff_t    ff_before;
  share_t share_before;
  rv_t    rv_before;
  int     monitor_errors;
  int     rv_errors;
  u16_t   vref_recent[$];
  logic   rv_have;
  u16_t   rv_vref;
  logic   rv_ok_expected;

  function automatic void note_vref(input u16_t value);
    foreach (vref_recent[i]) if (vref_recent[i] == value) return;
    vref_recent.push_back(value);
    if (vref_recent.size() > VREF_KEPT) void'(vref_recent.pop_front());
  endfunction

  // The VREF whose reciprocal is this RV, or -1
  function automatic int rv_source(input rv_t value);
    for (int i = vref_recent.size() - 1; i >= 0; i--) begin
      if (ref_rcp(longint'(vref_recent[i])) == longint'(value)) return int'(vref_recent[i]);
    end
    return -1;
  endfunction

  function automatic void rv_error(input string what);
    rv_errors++;
    if (rv_errors <= 10) $display("FAIL cycle %0d: %s", cycle, what);
  endfunction

  initial begin
    monitor_errors = 0;
    rv_errors      = 0;
    rv_have        = 1'b0;
    rv_vref        = '0;
    rv_ok_expected = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        cycle++;
        if (ff_valid) begin
          ff_seen.push_back(event_t'{cycle, longint'(ff)});
        end
        if (share_valid) begin
          share_seen.push_back(event_t'{cycle, longint'(share)});
        end
        if (rv_valid) begin
          rv_seen.push_back(event_t'{cycle, longint'(rv)});
          if (rv_source(rv) < 0) begin
            rv_error($sformatf("RV %0d is the reciprocal of no recent VREF", rv));
          end else begin
            rv_have = 1'b1;
            rv_vref = u16_t'(rv_source(rv));
          end
        end
        if (rv_ok !== rv_ok_expected) begin
          rv_error($sformatf("rv_ok %0b, expected %0b", rv_ok, rv_ok_expected));
        end
        if ((rv_valid && (ff_valid || share_valid)) || (!rv_valid && rv != rv_before)) begin
          rv_error("RV strobe shared with another result, or RV changed without its strobe");
        end
        if ((uv_before && !ff_stale) || (ff_valid && ff_stale) || (ff_valid && share_valid) ||
            (stale_before && !ff_stale && !ff_valid) || (!stale_before && ff_stale && !uv_before) ||
            (!ff_valid && ff != ff_before) || (!share_valid && share != share_before)) begin
          monitor_errors++;
          if (monitor_errors <= 10) begin
            $display("FAIL cycle %0d: output rule broken (uv %0b stale %0b->%0b ff_valid %0b)",
                     cycle, uv_before, stale_before, ff_stale, ff_valid);
          end
        end
      end
      uv_before      = vin_uv;
      stale_before   = ff_stale;
      ff_before      = ff;
      share_before   = share;
      rv_before      = rv;
      rv_ok_expected = rst_n && rv_have && rv_vref == cfg.vref;
      note_vref(cfg.vref);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // Each step drives its strobes for one cycle, from one falling edge to the
  // next.
  task automatic step(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      vinf_valid = 1'b0;
      itot_valid = 1'b0;
    end
  endtask

  task automatic put_vin(input vinf_t value);
    vinf_valid = 1'b1;
    vinf       = value;
  endtask

  task automatic put_itot(input itot_t value, input logic [N8_W-1:0] weight);
    itot_valid = 1'b1;
    itot       = value;
    n8         = weight;
  endtask

  task automatic clear_seen();
    ff_seen.delete();
    share_seen.delete();
  endtask

  // Compares the strobes seen since the last clear with the expected values
  task automatic expect_seen(input string name, input longint ff_exp[$],
                             input longint share_exp[$]);
    string got;
    logic  ok;

    ok = (ff_seen.size() == ff_exp.size()) && (share_seen.size() == share_exp.size());
    foreach (ff_exp[i]) begin
      if (ok && ff_seen[i].value != ff_exp[i]) begin
        ok = 1'b0;
      end
    end
    foreach (share_exp[i]) begin
      if (ok && share_seen[i].value != share_exp[i]) begin
        ok = 1'b0;
      end
    end
    got = "";
    foreach (ff_seen[i]) got = {got, $sformatf(" ff %0d@%0d", ff_seen[i].value, ff_seen[i].cycle)};
    foreach (share_seen[i])
      got = {got, $sformatf(" share %0d@%0d", share_seen[i].value, share_seen[i].cycle)};
    check(ok, {name, ": got", got});
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Called with reset still low, after several reset edges
  task automatic case_in_reset();
    check(ff_stale && ff == '0 && share == '0 && !ff_valid && !share_valid,
          "outputs while in reset");
    check(rv == '0 && !rv_valid && !rv_ok, "reciprocal outputs while in reset");
  endtask

  task automatic case_reset_and_uv();
    longint none[$];
    none = {};
    check(ff_seen.size() == 0 && share_seen.size() == 0,
          "no strobe in the first cycle after reset");
    check(ff_stale && ff == '0 && share == '0 && !ff_valid && !share_valid, "reset values");
    check(rv_seen.size() == 0 && !rv_ok, "no reciprocal in the first cycle after reset");
    clear_seen();
    put_vin(2400 * 16);
    step(3);
    put_vin(2400 * 16);
    put_itot(640, 0);
    step(QUIET);
    expect_seen("no FF while Vin UV, no sharing with N8 = 0", none, none);
    check(ff_stale, "stale while Vin UV");
    check(rv_seen.size() == 1 && rv_seen[0].value == ref_rcp(longint'(RST_VREF)) && rv_ok,
          "first reciprocal after reset, Vin UV notwithstanding");
  endtask

  // Also measures the cycles from an FF request on an idle divider to its
  // strobe, for the cases that place Vin UV at the end of a division
  int ff_delay;

  task automatic case_first_ff();
    longint vin_code;
    longint ff_exp   [$];
    longint none     [$];
    int     request;

    vin_uv = 1'b0;
    step(2);
    clear_seen();
    vin_code = 2400 * 16;
    put_vin(vinf_t'(vin_code));
    request = cycle + 1;
    step(MAX_WAIT);
    ff_exp = {ref_ff(longint'(cfg.vref), vin_code)};
    none   = {};
    expect_seen("first FF after Vin UV clears", ff_exp, none);
    check(!ff_stale && ff == ff_t'(ff_exp[0]), "FF held and fresh");
    ff_delay = (ff_seen.size() == 1) ? ff_seen[0].cycle - request : MAX_WAIT;
    $display("FF request to strobe on an idle divider: %0d cycles", ff_delay);
  endtask

  // Vin UV in the last cycle of the division discards it, and Vin UV in the
  // cycle of the strobe does not
  task automatic case_uv_at_done();
    longint ff_exp[$];
    longint none  [$];

    none = {};
    clear_seen();
    put_vin(2350 * 16);
    step(ff_delay - 1);
    vin_uv = 1'b1;
    step();
    vin_uv = 1'b0;
    step(MAX_WAIT);
    expect_seen("Vin UV in the done cycle discards the FF", none, none);

    clear_seen();
    put_vin(2350 * 16);
    step(ff_delay);
    vin_uv = 1'b1;
    check(ff_valid && !ff_stale, "FF strobed in the cycle Vin UV rises");
    step();
    vin_uv = 1'b0;
    check(ff_stale, "stale after Vin UV at the strobe");
    step(MAX_WAIT);
    ff_exp = {ref_ff(longint'(cfg.vref), 2350 * 16)};
    expect_seen("Vin UV in the strobe cycle keeps the FF", ff_exp, none);
  endtask

  // A sharing division is under way while both clients queue two requests,
  // the sharing one first. Only the newest of each runs, FF first.
  task automatic case_replace_and_priority();
    longint ff_exp[$];
    longint share_exp[$];

    clear_seen();
    cfg.vref = 16'd9600;
    put_itot(12000, 8);
    step(2);
    put_itot(-500, 8);
    step();
    put_vin(2300 * 16);
    step();
    put_itot(20000, 5);
    step();
    cfg.vref = 16'd12000;
    put_vin(2250 * 16 + 7);
    step();
    cfg.vref = 16'd9600;
    step(3 * MAX_WAIT);
    ff_exp = {ref_ff(12000, 2250 * 16 + 7)};
    share_exp = {ref_share(12000, 8), ref_share(20000, 5)};
    expect_seen("replacement and FF priority", ff_exp, share_exp);
    check(
        ff_seen.size() == 1 && share_seen.size() == 2 &&
          share_seen[0].cycle < ff_seen[0].cycle && ff_seen[0].cycle < share_seen[1].cycle,
        "order share, FF, share");
  endtask

  task automatic case_uv_mid_divide();
    longint ff_exp[$];
    longint none[$];
    ff_t    ff_held;

    none = {};
    ff_held = ff;
    clear_seen();
    put_vin(2200 * 16);
    step(6);
    vin_uv = 1'b1;
    step();
    vin_uv = 1'b0;
    check(ff_stale, "stale in the cycle after Vin UV rises");
    step(MAX_WAIT);
    expect_seen("FF divided across a Vin UV pulse is discarded", none, none);
    check(ff_stale && ff == ff_held, "FF held and stale after discard");

    clear_seen();
    put_vin(2100 * 16 + 3);
    step(MAX_WAIT);
    ff_exp = {ref_ff(longint'(cfg.vref), 2100 * 16 + 3)};
    expect_seen("recovery after Vin UV", ff_exp, none);
    check(!ff_stale, "stale cleared by the accepted FF");
  endtask

  // A pending FF request is dropped by Vin UV even when UV has ended before
  // the divider is free
  task automatic case_uv_drops_pending();
    longint share_exp[$];
    longint none[$];

    none = {};
    clear_seen();
    put_itot(30000, 16);
    step(2);
    put_vin(2000 * 16);
    step(2);
    vin_uv = 1'b1;
    step();
    vin_uv = 1'b0;
    step(2 * MAX_WAIT);
    share_exp = {ref_share(30000, 16)};
    expect_seen("pending FF dropped by Vin UV", none, share_exp);
    check(ff_stale, "stale after dropped request");
  endtask

  // A request with N8 = 0 is not issued and leaves a pending one in place
  task automatic case_n8_zero();
    longint share_exp[$];
    longint none[$];

    none = {};
    clear_seen();
    put_itot(4000, 3);
    step(2);
    put_itot(5000, 7);
    step();
    put_itot(6000, 0);
    step(2 * MAX_WAIT);
    share_exp = {ref_share(4000, 3), ref_share(5000, 7)};
    expect_seen("N8 = 0 not issued", none, share_exp);
  endtask

  task automatic case_flags();
    longint none[$];
    longint ff_exp[$];
    longint share_exp[$];

    none = {};
    clear_seen();
    put_vin(0);
    step(MAX_WAIT);
    cfg.vref = 16'hFFFF;
    put_vin(100);
    step(MAX_WAIT);
    expect_seen("divide by zero and overflow discarded", none, none);
    check(ff_stale, "still stale after discarded results");

    clear_seen();
    put_vin(16383);
    step(MAX_WAIT);
    put_vin(16384);
    step(MAX_WAIT);
    cfg.vref = 16'd9600;
    put_itot(-(1 << 19), 64);
    step(MAX_WAIT);
    put_itot((1 << 19) - 1, 1);
    step(MAX_WAIT);
    put_itot(777, 13);
    step(MAX_WAIT);
    ff_exp = {ref_ff(65535, 16384)};
    share_exp = {0, ref_share((1 << 19) - 1, 1), ref_share(777, 13)};
    expect_seen("largest FF and sharing limits", ff_exp, share_exp);
    check(ref_ff(65535, 16383) < 0 && ff_exp[0] == 64'd16776960, "FF range edge in the reference");
  endtask

  // The reciprocal client runs whenever no RV is valid for the present VREF,
  // Vin undervoltage included, after FF and sharing
  task automatic case_reciprocal();
    longint none     [$];
    longint ff_exp   [$];
    longint share_exp[$];

    none = {};
    cfg.vref = 16'd9600;
    step(2 * MAX_WAIT);
    rv_seen.delete();
    clear_seen();
    step(QUIET);
    check(rv_seen.size() == 0 && rv_ok && rv == rv_t'(ref_rcp(9600)),
          "no reciprocal while the RV is valid");

    // new VREF under Vin UV
    vin_uv   = 1'b1;
    cfg.vref = 16'd12000;
    step(2);
    check(!rv_ok, "rv_ok low the cycle after a VREF change");
    step(MAX_WAIT);
    check(rv_seen.size() == 1 && rv_seen[0].value == ref_rcp(12000) && rv_ok,
          "reciprocal of a new VREF under Vin UV");
    vin_uv = 1'b0;
    step(MAX_WAIT);

    // a sharing division under way while all three clients queue
    rv_seen.delete();
    clear_seen();
    put_itot(9000, 8);
    step(2);
    cfg.vref = 16'd10000;
    put_itot(7000, 8);
    step();
    put_vin(2400 * 16);
    step(4 * MAX_WAIT);
    ff_exp    = {ref_ff(10000, 2400 * 16)};
    share_exp = {ref_share(9000, 8), ref_share(7000, 8)};
    expect_seen("three clients queued", ff_exp, share_exp);
    check(
        rv_seen.size() == 1 && ff_seen.size() == 1 && share_seen.size() == 2 &&
          rv_seen[0].value == ref_rcp(10000) && share_seen[0].cycle < ff_seen[0].cycle &&
          ff_seen[0].cycle < share_seen[1].cycle && share_seen[1].cycle < rv_seen[0].cycle,
        "order sharing, FF, sharing, reciprocal");

    // VREF changed during the division: its result comes, then one for the new VREF
    rv_seen.delete();
    cfg.vref = 16'd11000;
    step(5);
    cfg.vref = 16'd10500;
    step(3 * MAX_WAIT);
    check(
        rv_seen.size() == 2 && rv_seen[0].value == ref_rcp(11000) &&
          rv_seen[1].value == ref_rcp(10500) && rv_ok,
        "reciprocal of a VREF changed during its division, then of the new one");

    // a VREF below 1639 overflows the quotient and never gives an RV
    rv_seen.delete();
    clear_seen();
    cfg.vref = 16'd1638;
    step(2);
    put_vin(2400 * 16);
    step(MAX_WAIT);
    put_itot(5000, 8);
    step(2 * MAX_WAIT);
    ff_exp    = {ref_ff(1638, 2400 * 16)};
    share_exp = {ref_share(5000, 8)};
    expect_seen("FF and sharing beside an overflowing reciprocal", ff_exp, share_exp);
    check(rv_seen.size() == 0 && !rv_ok, "no reciprocal for VREF 1638");
    check(ref_rcp(1638) < 0 && ref_rcp(1639) == 16771074, "reciprocal range edge in the reference");
    cfg.vref = 16'd1639;
    step(MAX_WAIT);
    check(rv_seen.size() == 1 && rv_seen[0].value == 16771074 && rv_ok,
          "reciprocal at the lowest VREF");
    cfg.vref = RST_VREF;
    step(MAX_WAIT);
  endtask

  // ---------------------------------------------------------------------------
  // Random soak
  // ---------------------------------------------------------------------------
  // Every strobe must carry the result of a request made while Vin was good,
  // newer than the last one delivered and with no Vin UV since. Once the
  // requests stop, the newest of each client must be the last one delivered.
  typedef struct {
    int     cycle;
    longint value;
  } request_t;

  task automatic match_results(input string name, input request_t reqs[$], input event_t seen[$],
                               input int uv_cycles[$], input logic is_ff, input logic live);
    int next_req;
    int found;
    int errors;
    int last;

    next_req = 0;
    errors   = 0;
    foreach (seen[i]) begin
      found = -1;
      for (int r = next_req; r < reqs.size() && reqs[r].cycle < seen[i].cycle; r++) begin
        if (found < 0 && reqs[r].value == seen[i].value &&
            seen[i].cycle - reqs[r].cycle <= SOAK_WAIT) begin
          found = r;
        end
      end
      if (found >= 0 && is_ff) begin
        foreach (uv_cycles[u]) begin
          if (uv_cycles[u] >= reqs[found].cycle && uv_cycles[u] < seen[i].cycle) begin
            found = -1;
          end
        end
      end
      if (found < 0) begin
        errors++;
        if (errors <= 5) begin
          $display("FAIL %s soak: result %0d at cycle %0d matches no request", name, seen[i].value,
                   seen[i].cycle);
        end
      end else begin
        next_req = found + 1;
      end
    end
    check(errors == 0, $sformatf("%s soak: %0d results, %0d unmatched", name, seen.size(), errors));

    last = seen.size() - 1;
    check(
        !live || (last >= 0 && seen[last].value == reqs[reqs.size()-1].value &&
                    seen[last].cycle > reqs[reqs.size()-1].cycle),
        $sformatf("%s soak: newest request delivered last", name));
  endtask

  task automatic case_soak();
    request_t ff_reqs   [$];
    request_t share_reqs[$];
    int       uv_cycles [$];
    int       value;
    int       weight;
    longint   expected;
    logic     ff_live;

    clear_seen();
    rv_seen.delete();
    for (int k = 0; k < SOAK_CYCLES; k++) begin
      if (next_rand() % 997 == 0) begin
        vin_uv = !vin_uv;
      end else if (vin_uv && next_rand() % 64 == 0) begin
        vin_uv = 1'b0;
      end
      if (next_rand() % 200 == 0) begin
        cfg.vref = u16_t'(8000 + next_rand() % 8000);
      end
      if (vin_uv) begin
        uv_cycles.push_back(cycle + 1);
      end
      if (next_rand() % 100 == 0) begin
        value = int'(next_rand() % 65536);
        if (next_rand() % 4 != 0) begin
          value = 1600 + value % 38400;
        end
        put_vin(vinf_t'(value));
        expected = ref_ff(longint'(cfg.vref), longint'(value));
        if (!vin_uv && expected >= 0) begin
          ff_reqs.push_back(request_t'{cycle + 1, expected});
        end else if (!vin_uv) begin
          ff_reqs.push_back(request_t'{cycle + 1, -2});
        end
      end
      if (next_rand() % 50 == 0) begin
        value  = int'(next_rand() % (1 << ITOT_W)) - (1 << (ITOT_W - 1));
        weight = int'(next_rand() % 65);
        put_itot(itot_t'(value), N8_W'(weight));
        if (weight != 0) begin
          share_reqs.push_back(request_t
'{cycle + 1, ref_share(longint'(value), longint'(weight))});
        end
      end
      step();
    end
    vin_uv = 1'b0;
    step(3 * MAX_WAIT);

    // The newest FF must arrive unless its result has a flag set or Vin UV
    // came after it
    ff_live = ff_reqs.size() > 0 && ff_reqs[ff_reqs.size()-1].value >= 0;
    foreach (uv_cycles[u]) begin
      if (ff_live && uv_cycles[u] >= ff_reqs[ff_reqs.size()-1].cycle) begin
        ff_live = 1'b0;
      end
    end
    match_results("FF", ff_reqs, ff_seen, uv_cycles, 1'b1, ff_live);
    match_results("sharing", share_reqs, share_seen, uv_cycles, 1'b0, share_reqs.size() > 0);
    check(ff_seen.size() > 100 && share_seen.size() > 100, "soak delivered enough results");
    check(rv_seen.size() > 20 && rv_ok && rv == rv_t'(ref_rcp(longint'(cfg.vref))), $sformatf(
          "soak: %0d reciprocals, the last one for the present VREF", rv_seen.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int list_seed;
    if ($value$plusargs("SEED=%d", list_seed)) rng = SEED + (64'(list_seed - 1) << 32);
    cycle      = 0;
    cfg        = '0;
    cfg.vref   = RST_VREF;
    rst_n      = 1'b0;
    vinf_valid = 1'b0;
    vinf       = '0;
    vin_uv     = 1'b1;
    itot_valid = 1'b0;
    itot       = '0;
    n8         = '0;
    step(4);
    case_in_reset();
    rst_n = 1'b1;
    step();

    case_reset_and_uv();
    case_first_ff();
    case_replace_and_priority();
    case_uv_mid_divide();
    case_uv_at_done();
    case_uv_drops_pending();
    case_n8_zero();
    case_flags();
    case_reciprocal();
    case_soak();

    check(monitor_errors == 0, $sformatf("output rules, %0d cycles", cycle));
    check(rv_errors == 0, $sformatf("reciprocal rules, %0d errors", rv_errors));
    if (failed != 0 || passed == 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
