// =============================================================================
// tb_regfile.sv : register-file bench for status, telemetry and VINUV_CFG
// =============================================================================

module tb_regfile;
  import mrm_pkg::*;
  import mrm_reg_pkg::*;

  localparam int ROUNDS = 200;
  localparam int DONE_LIMIT = 8;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   wr_req;
  addr_t                  wr_addr;
  data_t                  wr_data;
  logic         [    3:0] wr_strb;
  logic                   wr_done;
  logic         [    1:0] wr_resp;
  logic                   rd_req;
  addr_t                  rd_addr;
  logic                   rd_done;
  data_t                  rd_data;
  logic         [    1:0] rd_resp;
  cfg_t                   cfg;
  stat_t                  stat;
  rail_cause_t            rail_cause;
  phase_cause_t [NPH-1:0] phase_cause;
  logic                   unused_outputs;

  logic                   coef_commit;
  bank_t                  coef_commit_bank;
  logic                   drop_clr;
  rail_cause_t            rail_cause_clr;
  phase_cause_t [NPH-1:0] phase_cause_clr;
  logic                   time_load;
  time_t                  time_load_value;
  logic                   hint_push;
  time_t                  hint_ts;
  hint_tag_t              hint_tag;
  hint_load_t             hint_load;
  hint_dur_t              hint_dur;
  logic                   hint_cancel;
  hint_tag_t              hint_cancel_tag;
  logic                   hint_pop;
  logic                   hint_drops_clr;
  logic                   irq;

  mrm_regfile u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wr_req          (wr_req),
      .i_wr_addr         (wr_addr),
      .i_wr_data         (wr_data),
      .i_wr_strb         (wr_strb),
      .o_wr_done         (wr_done),
      .o_wr_resp         (wr_resp),
      .i_rd_req          (rd_req),
      .i_rd_addr         (rd_addr),
      .o_rd_done         (rd_done),
      .o_rd_data         (rd_data),
      .o_rd_resp         (rd_resp),
      .o_cfg             (cfg),
      .i_stat            (stat),
      .o_coef_commit     (coef_commit),
      .o_coef_commit_bank(coef_commit_bank),
      .o_drop_clr        (drop_clr),
      .i_rail_cause      (rail_cause),
      .i_phase_cause     (phase_cause),
      .i_rail_trip       (1'b0),
      .o_rail_cause_clr  (rail_cause_clr),
      .o_phase_cause_clr (phase_cause_clr),
      .i_time            ('0),
      .o_time_load       (time_load),
      .o_time_load_value (time_load_value),
      .o_hint_push       (hint_push),
      .o_hint_ts         (hint_ts),
      .o_hint_tag        (hint_tag),
      .o_hint_load       (hint_load),
      .o_hint_dur        (hint_dur),
      .i_hint_push_done  (1'b0),
      .i_hint_push_result(HPUSH_OK),
      .o_hint_cancel     (hint_cancel),
      .o_hint_cancel_tag (hint_cancel_tag),
      .o_hint_pop        (hint_pop),
      .i_hint_event_valid(1'b0),
      .i_hint_event      ('0),
      .i_hint_live_count ('0),
      .i_hint_log_count  ('0),
      .i_hint_empty      (1'b1),
      .i_hint_drops      ('0),
      .o_hint_drops_clr  (hint_drops_clr),
      .o_irq             (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Checks and bus steps
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("[%0t] %s", $time, what);
    end
  endfunction

  task automatic read(input addr_t addr, output data_t data, output logic [1:0] resp);
    int waited;
    @(negedge clk);
    rd_req  = 1'b1;
    rd_addr = addr;
    @(negedge clk);
    rd_req = 1'b0;
    waited = 0;
    while (!rd_done && waited < DONE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(rd_done, $sformatf("read of 0x%03h never completed", addr));
    data = rd_data;
    resp = rd_resp;
  endtask

  task automatic write(input addr_t addr, input data_t data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int waited;
    @(negedge clk);
    wr_req  = 1'b1;
    wr_addr = addr;
    wr_data = data;
    wr_strb = strb;
    @(negedge clk);
    wr_req = 1'b0;
    waited = 0;
    while (!wr_done && waited < DONE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(wr_done, $sformatf("write of 0x%03h never completed", addr));
    resp = wr_resp;
  endtask

  task automatic read_check(input addr_t addr, input data_t expected, input string what);
    data_t       data;
    logic  [1:0] resp;
    read(addr, data, resp);
    check(resp == RESP_OKAY && data == expected, $sformatf(
          "%s (0x%03h): read 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, expected));
  endtask

  function automatic data_t sign_extend(input longint value, input int width);
    longint mask;
    mask  = (64'sd1 <<< width) - 1;
    value = value & mask;
    if (value >= (64'sd1 <<< (width - 1))) value = value - (64'sd1 <<< width);
    return data_t'(value);
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // ---------------------------------------------------------------------------
  // Status, telemetry and causes against the register tables
  // ---------------------------------------------------------------------------
  task automatic randomize_inputs();
    logic [$bits(stat_t)-1:0] bits;
    for (int k = 0; k < $bits(stat_t); k += 32) bits[k+:32] = random_word();
    stat        = stat_t'(bits);
    rail_cause  = rail_cause_t'(random_word());
    phase_cause = (NPH * PHASE_CAUSE_W)'({random_word(), random_word()});
  endtask

  task automatic test_status_words();
    data_t expected;
    for (int round = 0; round < ROUNDS; round++) begin
      randomize_inputs();

      expected        = '0;
      expected[1:0]   = stat.loop_state[1:0];
      expected[2]     = stat.fast_active;
      expected[3]     = stat.ff_stale;
      expected[4]     = stat.vin_uv;
      expected[5]     = stat.loop_state[2];
      expected[11:8]  = stat.n_switching;
      expected[15:12] = stat.n_target;
      expected[23:16] = stat.usable;
      expected[31:24] = stat.switching;
      read_check(A_STATUS, expected, "STATUS");
      read_check(A_RAIL_CAUSE, data_t'(rail_cause), "RAIL_CAUSE");
      read_check(A_DROP_COUNT, data_t'(stat.drop_count), "DROP_COUNT");
      read_check(A_COEF_COMMIT, data_t'(stat.coef_pending) << 8, "COEF_COMMIT pending");

      for (int p = 0; p < NPH; p++) begin
        expected        = '0;
        expected[2:0]   = stat.phase_state[p];
        expected[7:4]   = stat.weight[p];
        expected[8]     = stat.phase_en[p];
        expected[9]     = stat.ready_sync[p];
        expected[10]    = stat.usable[p];
        expected[31:12] = stat.wake_lat[p];
        read_check(A_PHASE_STATUS_BASE + addr_t'(4 * p), expected, $sformatf("PHASE_STATUS[%0d]", p
                   ));
        read_check(A_IMON_AVG_BASE + addr_t'(4 * p), {stat.iraw_avg[p], stat.ical_avg[p]},
                   $sformatf("IMON_AVG[%0d]", p));
        read_check(A_TRIM_BASE + addr_t'(4 * p), data_t'(stat.trim[p]), $sformatf("TRIM[%0d]", p));
        read_check(A_PHASE_CAUSE_BASE + addr_t'(4 * p), data_t'(phase_cause[p]), $sformatf(
                   "PHASE_CAUSE[%0d]", p));
      end

      read_check(A_ITOTAL, sign_extend(longint'(stat.itotal), ITOT_W), "ITOTAL");
      read_check(A_VIN_FILT, data_t'(stat.vin_filt), "VIN_FILT");
      read_check(A_FF, data_t'(stat.ff), "FF");
      read_check(A_DUTY, data_t'(stat.duty), "DUTY");
      read_check(A_COMP_U, sign_extend(longint'(stat.comp_u), U_W), "COMP_U");
      read_check(A_COMP_I, sign_extend(longint'(stat.comp_i), U_W), "COMP_I");
      read_check(A_EST, sign_extend(longint'(stat.est), ITOT_W), "EST");
      read_check(A_SHARE, data_t'(stat.share), "SHARE");
    end
  endtask

  // ---------------------------------------------------------------------------
  // VINUV_CFG: reset value, byte strobes and the protection fields
  // ---------------------------------------------------------------------------
  task automatic test_vinuv_cfg();
    data_t       value;
    data_t       word;
    logic  [3:0] strb;
    logic  [1:0] resp;

    word = 32'h0640_7080;
    read_check(A_VINUV_CFG, word, "VINUV_CFG reset value");
    for (int round = 0; round < ROUNDS; round++) begin
      value = random_word();
      strb  = 4'($urandom_range(1, 15));
      write(A_VINUV_CFG, value, strb, resp);
      check(resp == RESP_OKAY, $sformatf("VINUV_CFG write resp %0d", resp));
      for (int b = 0; b < 4; b++) if (strb[b]) word[8*b+:8] = value[8*b+:8];
      read_check(A_VINUV_CFG, word, "VINUV_CFG after a write");
      check(cfg.vinuv_th == word[15:0] && cfg.vinuv_hyst == word[31:16], $sformatf(
            "VINUV_CFG fields %0d and %0d, expected %0d and %0d",
            cfg.vinuv_th,
            cfg.vinuv_hyst,
            word[15:0],
            word[31:16]
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // RLL: load line and droop-filter field, range of LL_K after the strobes
  // ---------------------------------------------------------------------------
  localparam int LL_K_LIMIT = 10;
  localparam data_t RLL_FIELDS = 32'h000F_FFFF;

  task automatic test_rll();
    data_t       value;
    data_t       word;
    data_t       merged;
    logic  [3:0] strb;
    logic  [1:0] resp;
    int          refused = 0;

    word = '0;
    read_check(A_RLL, word, "RLL reset value");
    check(cfg.ll_k == '0, "LL_K reset value");
    for (int round = 0; round < ROUNDS; round++) begin
      value = random_word();
      if (round % 4 == 0) value[19:16] = 4'($urandom_range(0, LL_K_LIMIT));
      strb = 4'($urandom_range(1, 15));
      write(A_RLL, value, strb, resp);
      merged = word;
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = value[8*b+:8];
      merged = merged & RLL_FIELDS;
      if (int'(merged[19:16]) > LL_K_LIMIT) begin
        refused++;
        check(resp == RESP_SLVERR, $sformatf(
              "RLL write with LL_K %0d: resp %0d", merged[19:16], resp));
      end else begin
        check(resp == RESP_OKAY, $sformatf("RLL write with LL_K %0d: resp %0d", merged[19:16], resp
              ));
        word = merged;
      end
      read_check(A_RLL, word, "RLL after a write");
      check(
          cfg.rll == word[15:0] && cfg.ll_k == word[19:16], $sformatf(
          "RLL fields %0d and %0d, expected %0d and %0d", cfg.rll, cfg.ll_k, word[15:0], word[19:16]
          ));
    end
    check(refused > 0 && refused < ROUNDS, $sformatf(
          "RLL writes refused %0d of %0d", refused, ROUNDS));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n   = 1'b0;
    wr_req  = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_strb = '0;
    rd_req  = 1'b0;
    rd_addr = '0;
    stat    = '0;
    rail_cause  = '0;
    phase_cause = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_vinuv_cfg();
    test_rll();
    test_status_words();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "register-file bench failed");
    $finish;
  end

  assign unused_outputs = ^{coef_commit, coef_commit_bank, drop_clr, rail_cause_clr,
                            phase_cause_clr, time_load, time_load_value, hint_push, hint_ts,
                            hint_tag, hint_load, hint_dur, hint_cancel, hint_cancel_tag, hint_pop,
                            hint_drops_clr, irq};

endmodule
