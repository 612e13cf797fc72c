// =============================================================================
// tb_dpc_regfile.sv : DPC register-file bench against the register tables
// =============================================================================

module tb_dpc_regfile
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
#(
    parameter int NS = 8,
    parameter int NC = 16
);

  localparam int ROUNDS = 600;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  logic                             wr_req;
  addr_t                            wr_addr;
  data_t                            wr_data;
  logic       [   3:0]              wr_strb;
  logic                             wr_done;
  logic       [   1:0]              wr_resp;
  logic                             rd_req;
  addr_t                            rd_addr;
  logic                             rd_done;
  data_t                            rd_data;
  logic       [   1:0]              rd_resp;
  droop_cfg_t                       droop_cfg;
  cap_cfg_t                         cap_cfg;
  thr_cfg_t                         thr_cfg;
  logic       [NS-1:0]              sns_stat_clr;
  logic                             peak_clr;
  cause_t                           cause_set;
  dpc_state_e                       state;
  logic                             alert;
  logic                             tlm_stale;
  logic       [NS-1:0]              sns_stale;
  corr_t      [NS-1:0]              min_code;
  logic       [NS-1:0][EVENT_W-1:0] sns_events;
  logic       [  15:0]              updates;
  power_t                           power;
  power_t                           avg_short;
  power_t                           avg_long;
  curr_t                            peak_curr;
  demand_t                          cap_demand;
  demand_t                          pl1_demand;
  demand_t                          pl2_demand;
  demand_t                          icc_demand;
  demand_t                          dmax;
  logic       [  15:0]              overruns;
  volt_t                            last_volt;
  curr_t                            last_curr;
  interval_t                        last_interval;
  energy_t                          energy;
  level_t     [NC-1:0]              level;
  blocked_t   [NC-1:0]              blocked;
  logic                             irq;

  mrm_dpc_regfile #(
      .NS(NS),
      .NC(NC)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wr_req       (wr_req),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_wr_strb      (wr_strb),
      .o_wr_done      (wr_done),
      .o_wr_resp      (wr_resp),
      .i_rd_req       (rd_req),
      .i_rd_addr      (rd_addr),
      .o_rd_done      (rd_done),
      .o_rd_data      (rd_data),
      .o_rd_resp      (rd_resp),
      .o_droop_cfg    (droop_cfg),
      .o_cap_cfg      (cap_cfg),
      .o_thr_cfg      (thr_cfg),
      .o_sns_stat_clr (sns_stat_clr),
      .o_peak_clr     (peak_clr),
      .i_cause_set    (cause_set),
      .i_state        (state),
      .i_alert        (alert),
      .i_tlm_stale    (tlm_stale),
      .i_sns_stale    (sns_stale),
      .i_min_code     (min_code),
      .i_sns_events   (sns_events),
      .i_updates      (updates),
      .i_power        (power),
      .i_avg_short    (avg_short),
      .i_avg_long     (avg_long),
      .i_peak_curr    (peak_curr),
      .i_cap_demand   (cap_demand),
      .i_pl1_demand   (pl1_demand),
      .i_pl2_demand   (pl2_demand),
      .i_icc_demand   (icc_demand),
      .i_dmax         (dmax),
      .i_overruns     (overruns),
      .i_last_volt    (last_volt),
      .i_last_curr    (last_curr),
      .i_last_interval(last_interval),
      .i_energy       (energy),
      .i_level        (level),
      .i_blocked      (blocked),
      .o_irq          (irq)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Register tables of the interface specification
  // ---------------------------------------------------------------------------
  // Offsets and reset values are written out here rather than taken from the
  // register package, so that the bench checks the package too.
  typedef enum int {
    KIND_RW,
    KIND_RO,
    KIND_W1C,
    KIND_WC,
    KIND_NONE
  } kind_e;

  localparam data_t SNS_BITS = data_t'((64'd1 << NS) - 1);
  localparam data_t CLASS_BITS = data_t'((64'd1 << (2 * NC)) - 1);

  data_t shadow  [addr_t];
  data_t rw_mask [addr_t];
  data_t rw_reset[addr_t];

  function automatic void add_rw(addr_t addr, data_t mask, data_t reset_value);
    rw_mask[addr]  = mask;
    rw_reset[addr] = reset_value;
  endfunction

  function automatic void build_tables();
    add_rw(12'h004, 32'h0000_003F, 32'h0);
    add_rw(12'h010, 32'h0000_7F00 | SNS_BITS, 32'h0);
    add_rw(12'h014, SNS_BITS, 32'h0);
    add_rw(12'h018, 32'h00FF_FFFF, 32'h0);
    add_rw(12'h01C, 32'h0000_01FF, 32'h40);
    add_rw(12'h020, 32'h0000_01FF, 32'h80);
    add_rw(12'h024, 32'h0000_01FF, 32'h100);
    add_rw(12'h028, 32'h0003_FFFF, 32'h0002_0000);
    add_rw(12'h02C, 32'h0000_01FF, 32'h100);
    add_rw(12'h030, 32'h0000_FFFF, 32'h100);
    add_rw(12'h034, 32'hFFFF_01FF, 32'h0010_0008);
    add_rw(12'h038, CLASS_BITS, 32'h0);
    add_rw(12'h03C, 32'h0000_FFFF, 32'h0);
    for (int k = 0; k < 4; k++) add_rw(12'h040 + addr_t'(4 * k), 32'h0000_01FF, 32'h100);
    add_rw(12'h050, 32'h0000_1FFF, 32'h0);
    add_rw(12'h054, 32'h0000_1F1F, 32'h0000_0C04);
    add_rw(12'h058, 32'h001F_FFFF, 32'h001F_FFFF);
    add_rw(12'h05C, 32'h0000_FFFF, 32'h0);
    add_rw(12'h060, 32'h0000_FFFF, 32'h0);
    add_rw(12'h064, 32'h001F_FFFF, 32'h001F_FFFF);
    add_rw(12'h068, 32'h0000_FFFF, 32'h0);
    add_rw(12'h06C, 32'h0000_FFFF, 32'h0);
    add_rw(12'h070, 32'h0000_FFFF, 32'h0000_FFFF);
    add_rw(12'h074, 32'h0000_FFFF, 32'h0);
    add_rw(12'h078, 32'h0000_1FFF, 32'h0);
    for (int s = 0; s < NS; s++) add_rw(12'h080 + addr_t'(4 * s), 32'h0000_00FF, 32'h0);
    for (int c = 0; c < NC; c++) add_rw(12'h0C0 + addr_t'(4 * c), 32'h01FF_0000 | SNS_BITS, 32'h0);
  endfunction

  function automatic kind_e kind_of(addr_t addr);
    if (rw_mask.exists(addr)) return KIND_RW;
    if (addr == 12'h000 || addr == 12'h008) return KIND_RO;
    if (addr == 12'h00C) return KIND_W1C;
    if (addr == 12'h110) return KIND_WC;
    if (addr >= 12'h100 && addr <= 12'h130) return KIND_RO;
    if (addr == 12'h138 || addr == 12'h13C) return KIND_RO;
    if (addr >= 12'h140 && addr < 12'h140 + addr_t'(4 * NS)) return KIND_RO;
    if (addr >= 12'h180 && addr < 12'h180 + addr_t'(4 * NC)) return KIND_RO;
    if (addr >= 12'h200 && addr < 12'h200 + addr_t'(8 * NC)) return KIND_RO;
    return KIND_NONE;
  endfunction

  // Ranges, checked on the whole word after the strobes are merged
  function automatic bit legal(addr_t addr, data_t word);
    case (addr) inside
      12'h018: return word[7:0] >= word[15:8] && word[15:8] >= word[23:16];
      12'h01C, 12'h020, 12'h024, 12'h02C, [12'h040 : 12'h04C]: return word[8:0] <= 256;
      12'h034: return word[8:0] >= 1 && word[8:0] <= 256 && word[31:16] >= 1;
      12'h050, 12'h078: return word[12:0] <= 4096;
      12'h054: return word[4:0] <= 20 && word[12:8] <= 20;
      [12'h0C0 : 12'h0FC]: return word[24:16] <= 256;
      default: return 1'b1;
    endcase
  endfunction

  function automatic data_t read_value(addr_t addr);
    if (addr >= 12'h080 && addr <= 12'h09C) return data_t'(signed'(shadow[addr][7:0]));
    return shadow[addr];
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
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

  // Configuration outputs decoded from the shadow words
  function automatic void check_cfg(input string when);
    bit ok;
    ok = 1'b1;
    ok &= thr_cfg.en == shadow[12'h004][0];
    ok &= droop_cfg.droop_en == shadow[12'h004][1];
    ok &= cap_cfg.pl1_en == shadow[12'h004][2];
    ok &= cap_cfg.pl2_en == shadow[12'h004][3];
    ok &= cap_cfg.icc_en == shadow[12'h004][4];
    ok &= thr_cfg.alert_en == shadow[12'h004][5];
    ok &= data_t'(droop_cfg.sns_en) == shadow[12'h014];
    ok &= droop_cfg.th1 == shadow[12'h018][7:0];
    ok &= droop_cfg.th2 == shadow[12'h018][15:8];
    ok &= droop_cfg.th3 == shadow[12'h018][23:16];
    ok &= thr_cfg.lvl1 == shadow[12'h01C][8:0];
    ok &= thr_cfg.lvl2 == shadow[12'h020][8:0];
    ok &= thr_cfg.lvl3 == shadow[12'h024][8:0];
    ok &= droop_cfg.stale_timeout == shadow[12'h028][15:0];
    ok &= droop_cfg.stale_sev == shadow[12'h028][17:16];
    ok &= thr_cfg.alert_level == shadow[12'h02C][8:0];
    ok &= thr_cfg.hold == shadow[12'h030][15:0];
    ok &= thr_cfg.release_step == shadow[12'h034][8:0];
    ok &= thr_cfg.release_interval == shadow[12'h034][31:16];
    ok &= data_t'(cap_cfg.class_map) == shadow[12'h038];
    ok &= cap_cfg.tlm_timeout == shadow[12'h03C][15:0];
    for (int k = 0; k < 4; k++) ok &= cap_cfg.ceil[k] == shadow[12'h040+addr_t'(4*k)][8:0];
    ok &= cap_cfg.safe_demand == shadow[12'h050][12:0];
    ok &= cap_cfg.k_short == shadow[12'h054][4:0];
    ok &= cap_cfg.k_long == shadow[12'h054][12:8];
    ok &= cap_cfg.pl1_limit == shadow[12'h058][20:0];
    ok &= cap_cfg.pl1_kp == shadow[12'h05C][15:0];
    ok &= cap_cfg.pl1_ki == shadow[12'h060][15:0];
    ok &= cap_cfg.pl2_limit == shadow[12'h064][20:0];
    ok &= cap_cfg.pl2_kp == shadow[12'h068][15:0];
    ok &= cap_cfg.pl2_ki == shadow[12'h06C][15:0];
    ok &= cap_cfg.icc_limit == shadow[12'h070][15:0];
    ok &= cap_cfg.icc_hyst == shadow[12'h074][15:0];
    ok &= cap_cfg.icc_step == shadow[12'h078][12:0];
    for (int s = 0; s < NS_MAX; s++) begin
      ok &= droop_cfg.offset[s] == ((s < NS) ? shadow[12'h080+addr_t'(4*s)][7:0] : 8'h0);
    end
    for (int c = 0; c < NC_MAX; c++) begin
      ok &= droop_cfg.sns_mask[c] == ((c < NC) ? shadow[12'h0C0+addr_t'(4*c)][7:0] : 8'h0);
      ok &= thr_cfg.floor_level[c] == ((c < NC) ? shadow[12'h0C0+addr_t'(4*c)][24:16] : 9'h0);
    end
    check(ok, $sformatf("configuration outputs differ from the registers %s", when));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model of causes, interrupt and side-effect pulses
  // ---------------------------------------------------------------------------
  cause_t cause_model;
  cause_t irq_en_model;
  logic   irq_model;
  cause_t cause_at_read;
  int     stat_clr_seen;
  int     peak_clr_seen;
  int     irq_high_seen;
  int     set_and_clear_seen;

  function automatic cause_t valid_causes();
    return cause_t'(32'h7F00 | SNS_BITS);
  endfunction

  always @(posedge clk) begin
    cause_t          clear;
    logic   [NS-1:0] stat_expected;
    data_t           strobes;
    if (!rst_n) begin
      cause_model  <= '0;
      irq_en_model <= '0;
      irq_model    <= 1'b0;
    end else begin
      strobes = strobe_mask(wr_strb);
      clear   = '0;
      if (wr_req && (wr_addr & ~addr_t'(3)) == 12'h00C) clear = cause_t'(wr_data & strobes);
      if (wr_req && (wr_addr & ~addr_t'(3)) == 12'h010) begin
        irq_en_model <= cause_t'(((data_t'(irq_en_model) & ~strobes) | (wr_data & strobes)) &
                                 data_t'(valid_causes()));
      end
      if ((clear & cause_set & valid_causes()) != '0) set_and_clear_seen++;
      if (rd_req && (rd_addr & ~addr_t'(3)) == 12'h00C) cause_at_read <= cause_model;
      cause_model <= (cause_model & ~clear) | (cause_set & valid_causes());
      irq_model   <= |(cause_model & irq_en_model);

      stat_expected = '0;
      for (int s = 0; s < NS; s++) begin
        if (rd_req && (rd_addr & ~addr_t'(3)) == 12'h140 + addr_t'(4 * s)) stat_expected[s] = 1'b1;
      end
      check(sns_stat_clr == stat_expected, $sformatf(
            "o_sns_stat_clr %b, expected %b", sns_stat_clr, stat_expected));
      check(peak_clr == (wr_req && (wr_addr & ~addr_t'(3)) == 12'h110), $sformatf(
            "o_peak_clr %b", peak_clr));
      stat_clr_seen += (sns_stat_clr != '0);
      peak_clr_seen += peak_clr;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(irq == irq_model, $sformatf("o_irq %b, expected %b", irq, irq_model));
      irq_high_seen += irq;
    end
  end

  // ---------------------------------------------------------------------------
  // Bus steps
  // ---------------------------------------------------------------------------
  // Requests are driven at the falling edge. The caller checks the
  // configuration at the return, so a write must change it at the edge that
  // raises o_wr_done.
  task automatic write(input addr_t addr, input data_t data, input logic [3:0] strb,
                       output logic [1:0] resp);
    @(negedge clk);
    check_cfg("before a write takes effect");
    wr_req  = 1'b1;
    wr_addr = addr;
    wr_data = data;
    wr_strb = strb;
    @(negedge clk);
    wr_req = 1'b0;
    check(wr_done, $sformatf("write of 0x%03h not done one cycle after its request", addr));
    resp = wr_resp;
  endtask

  task automatic read(input addr_t addr, output data_t data, output logic [1:0] resp);
    @(negedge clk);
    rd_req  = 1'b1;
    rd_addr = addr;
    @(negedge clk);
    rd_req = 1'b0;
    check(rd_done, $sformatf("read of 0x%03h not done one cycle after its request", addr));
    data = rd_data;
    resp = rd_resp;
  endtask

  task automatic read_check(input addr_t addr, input data_t expected, input string what);
    data_t       data;
    logic  [1:0] resp;
    read(addr, data, resp);
    check(resp == RESP_OKAY && data == expected, $sformatf(
          "%s (0x%03h): read 0x%08h resp %0d, expected 0x%08h", what, addr, data, resp, expected));
  endtask

  // A write checked against the tables, shadow updated
  task automatic write_model(input addr_t addr, input data_t data, input logic [3:0] strb);
    logic  [1:0] resp;
    logic  [1:0] expected;
    data_t       merged;
    kind_e       kind;
    addr_t       word;
    word     = addr & ~addr_t'(3);
    kind     = kind_of(word);
    expected = RESP_OKAY;
    merged   = '0;
    unique case (kind)
      KIND_RW: begin
        merged = ((shadow[word] & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & rw_mask[word];
        if (!legal(word, merged)) expected = RESP_SLVERR;
      end
      KIND_RO:   expected = RESP_SLVERR;
      KIND_NONE: expected = RESP_DECERR;
      default:   ;
    endcase
    write(addr, data, strb, resp);
    check(resp == expected, $sformatf(
          "write of 0x%08h strobes %b to 0x%03h: resp %0d, expected %0d",
          data,
          strb,
          addr,
          resp,
          expected
          ));
    if (kind == KIND_RW && expected == RESP_OKAY) shadow[word] = merged;
    check_cfg($sformatf("after a write to 0x%03h", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Values that sit on and around the range limits
  // ---------------------------------------------------------------------------
  function automatic data_t edge_value(input int width);
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0: return 0;
      1: return 1;
      2: return 20 + $urandom_range(0, 1);
      3: return 256 + $urandom_range(0, 1);
      4: return 4096 + $urandom_range(0, 1);
      5: return (1 << width) - 1;
      default: return $urandom_range(0, (1 << width) - 1);
    endcase
  endfunction

  function automatic data_t random_data(input addr_t addr);
    data_t value;
    value = $urandom();
    case (addr) inside
      12'h018: begin
        value[7:0] = $urandom_range(0, 255);
        value[15:8] = ($urandom_range(0, 3) == 0) ? 8'($urandom()) :
            8'($urandom_range(0, value[7:0]));
        value[23:16] = ($urandom_range(0, 3) == 0) ? 8'($urandom()) :
            8'($urandom_range(0, value[15:8]));
      end
      12'h01C, 12'h020, 12'h024, 12'h02C, [12'h040 : 12'h04C]: value[8:0] = 9'(edge_value(9));
      12'h034: begin
        value[8:0]   = 9'(edge_value(9));
        value[31:16] = ($urandom_range(0, 3) == 0) ? 16'h0 : 16'($urandom());
      end
      12'h050, 12'h078: value[12:0] = 13'(edge_value(13));
      12'h054: begin
        value[4:0]  = 5'(edge_value(5));
        value[12:8] = 5'(edge_value(5));
      end
      [12'h0C0 : 12'h0FC]: value[24:16] = 9'(edge_value(9));
      default: ;
    endcase
    return value;
  endfunction

  function automatic addr_t random_cfg_addr();
    addr_t addrs[$];
    foreach (rw_mask[addr]) addrs.push_back(addr);
    return addrs[$urandom_range(0, addrs.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------
  // Telemetry inputs
  // ---------------------------------------------------------------------------
  task automatic randomize_inputs();
    state     = dpc_state_e'($urandom_range(0, 2));
    alert     = 1'($urandom());
    tlm_stale = 1'($urandom());
    sns_stale = NS'($urandom());
    for (int s = 0; s < NS; s++) begin
      min_code[s]   = corr_t'($urandom_range(0, 1023));
      sns_events[s] = EVENT_W'($urandom());
    end
    updates       = 16'($urandom());
    power         = power_t'($urandom());
    avg_short     = power_t'($urandom());
    avg_long      = power_t'($urandom());
    peak_curr     = curr_t'($urandom());
    cap_demand    = demand_t'($urandom());
    pl1_demand    = demand_t'($urandom());
    pl2_demand    = demand_t'($urandom());
    icc_demand    = demand_t'($urandom());
    dmax          = demand_t'($urandom());
    overruns      = 16'($urandom());
    last_volt     = volt_t'($urandom());
    last_curr     = curr_t'($urandom());
    last_interval = interval_t'($urandom());
    energy        = {$urandom(), $urandom()};
    for (int c = 0; c < NC; c++) begin
      level[c]   = level_t'($urandom());
      blocked[c] = {$urandom(), $urandom()};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    read_check(12'h000, 32'h4D52_4450, "ID");
    foreach (rw_mask[addr]) read_check(addr, rw_reset[addr], "reset value");
    read_check(12'h00C, 32'h0, "CAUSE after reset");
    check_cfg("after reset");
  endtask

  // Every word of the address space, read then written with random data
  task automatic test_map_sweep();
    data_t       data;
    logic  [1:0] resp;
    kind_e       kind;
    for (int word = 0; word < 1024; word++) begin
      kind = kind_of(addr_t'(4 * word));
      read(addr_t'(4 * word), data, resp);
      check(resp == ((kind == KIND_NONE) ? RESP_DECERR : RESP_OKAY), $sformatf(
            "read of 0x%03h: resp %0d", 4 * word, resp));
      write_model(addr_t'(4 * word) | addr_t'($urandom_range(0, 3)), random_data(addr_t'(4 * word)),
                  4'($urandom()));
    end
  endtask

  task automatic test_random_writes();
    addr_t addr;
    for (int round = 0; round < ROUNDS; round++) begin
      addr = random_cfg_addr();
      write_model(addr, random_data(addr), ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF);
      addr = random_cfg_addr();
      read_check(addr, read_value(addr), "read-back");
    end
  endtask

  // A read and a write of one register reach the unit in one cycle
  task automatic test_read_write_same_cycle();
    data_t old_value;
    data_t new_value;
    old_value = read_value(12'h030);
    new_value = old_value ^ 32'h0000_5A5A;
    @(negedge clk);
    wr_req  = 1'b1;
    wr_addr = 12'h030;
    wr_data = new_value;
    wr_strb = 4'hF;
    rd_req  = 1'b1;
    rd_addr = 12'h030;
    @(negedge clk);
    wr_req = 1'b0;
    rd_req = 1'b0;
    check(rd_done && rd_data == old_value, $sformatf(
          "HOLD read with its write: 0x%08h, expected 0x%08h", rd_data, old_value));
    check(wr_done && wr_resp == RESP_OKAY, "HOLD write with a read");
    shadow[12'h030] = new_value & rw_mask[12'h030];
    read_check(12'h030, shadow[12'h030], "HOLD after the write");
  endtask

  task automatic test_status_and_telemetry();
    data_t expected;
    for (int round = 0; round < ROUNDS / 10; round++) begin
      @(negedge clk);
      randomize_inputs();

      expected       = '0;
      expected[1:0]  = state;
      expected[2]    = alert;
      expected[3]    = tlm_stale;
      expected[15:8] = 8'(sns_stale);
      read_check(12'h008, expected, "STATUS");
      read_check(12'h100, data_t'(updates), "UPDATES");
      read_check(12'h104, data_t'(power), "POWER");
      read_check(12'h108, data_t'(avg_short), "AVG_SHORT");
      read_check(12'h10C, data_t'(avg_long), "AVG_LONG");
      read_check(12'h110, data_t'(peak_curr), "PEAK_CURR");
      read_check(12'h114, data_t'(cap_demand), "CAP_DEMAND");
      read_check(12'h118, data_t'(pl1_demand), "PL1_DEMAND");
      read_check(12'h11C, data_t'(pl2_demand), "PL2_DEMAND");
      read_check(12'h120, data_t'(icc_demand), "ICC_DEMAND");
      read_check(12'h124, data_t'(dmax), "DMAX");
      read_check(12'h128, data_t'(overruns), "OVERRUNS");
      read_check(12'h12C, {last_curr, last_volt}, "TLM_LAST");
      read_check(12'h130, data_t'(last_interval), "INTERVAL");
      for (int s = 0; s < NS; s++) begin
        expected = {sns_events[s], 16'(signed'(min_code[s]))};
        read_check(12'h140 + addr_t'(4 * s), expected, $sformatf("SNS_STAT[%0d]", s));
      end
      for (int c = 0; c < NC; c++) begin
        read_check(12'h180 + addr_t'(4 * c), data_t'(level[c]), $sformatf("LEVEL[%0d]", c));
      end
    end
  endtask

  // The high word read returns what the low word read saw, even after a carry
  task automatic test_snapshots();
    energy_t  energy_seen;
    blocked_t blocked_seen;
    for (int round = 0; round < ROUNDS / 20; round++) begin
      @(negedge clk);
      energy = {$urandom(), 32'hFFFF_FFFF};
      energy_seen = energy;
      rd_req = 1'b1;
      rd_addr = 12'h138;
      @(negedge clk);
      rd_req = 1'b0;
      energy = energy + 1;
      check(rd_data == energy_seen[31:0], "ENERGY_LO");
      read_check(12'h13C, energy_seen[63:32], "ENERGY_HI after a carry");
      read_check(12'h13C, energy_seen[63:32], "ENERGY_HI read twice");

      for (int c = 0; c < NC; c++) begin
        @(negedge clk);
        blocked[c] = {$urandom(), 32'hFFFF_FFFF};
        blocked_seen = blocked[c];
        rd_req = 1'b1;
        rd_addr = 12'h200 + addr_t'(8 * c);
        @(negedge clk);
        rd_req = 1'b0;
        blocked[c] = blocked[c] + 1;
        check(rd_data == blocked_seen[31:0], $sformatf("BLOCKED_LO[%0d]", c));
        for (int other = 0; other < NC; other++) blocked[other] = blocked[other] + 64'h1_0000_0000;
        read_check(12'h204 + addr_t'(8 * c), blocked_seen[63:32], $sformatf("BLOCKED_HI[%0d]", c));
      end
    end
  endtask

  task automatic test_snapshot_reset();
    read_check(12'h13C, 32'h0, "ENERGY_HI before any low word read");
    for (int c = 0; c < NC; c++) begin
      read_check(12'h204 + addr_t'(8 * c), 32'h0, $sformatf("BLOCKED_HI[%0d] after reset", c));
    end
  endtask

  // Causes set at random while software clears them, some in the same cycle
  task automatic test_causes();
    data_t       data;
    logic  [1:0] resp;
    fork
      begin
        repeat (ROUNDS * 4) begin
          @(negedge clk);
          cause_set = ($urandom_range(0, 3) == 0) ? cause_t'($urandom()) : '0;
        end
        @(negedge clk);
        cause_set = '0;
      end
      begin
        for (int round = 0; round < ROUNDS / 4; round++) begin
          if ($urandom_range(0, 3) == 0) begin
            write_model(12'h010, $urandom(), 4'($urandom()));
          end
          write_model(12'h00C, $urandom(), ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom()));
          read(12'h00C, data, resp);
          check(resp == RESP_OKAY && data == data_t'(cause_at_read), $sformatf(
                "CAUSE read 0x%08h, expected 0x%08h", data, cause_at_read));
        end
      end
    join
    repeat (2) @(negedge clk);
    write_model(12'h00C, 32'hFFFF_FFFF, 4'hF);
    @(negedge clk);
    check(cause_model == '0, "CAUSE after clearing every bit");
  endtask

  task automatic test_peak_clear();
    for (int strb = 0; strb < 16; strb++) write_model(12'h110, $urandom(), 4'(strb));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n              = 1'b0;
    wr_req             = 1'b0;
    wr_addr            = '0;
    wr_data            = '0;
    wr_strb            = '0;
    rd_req             = 1'b0;
    rd_addr            = '0;
    cause_set          = '0;
    stat_clr_seen      = 0;
    peak_clr_seen      = 0;
    irq_high_seen      = 0;
    set_and_clear_seen = 0;
    randomize_inputs();
    build_tables();
    foreach (rw_reset[addr]) shadow[addr] = rw_reset[addr];
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_snapshot_reset();
    test_random_writes();
    test_read_write_same_cycle();
    test_map_sweep();
    test_status_and_telemetry();
    test_snapshots();
    test_peak_clear();
    test_causes();

    // The random stimulus must have reached the cases it is meant to reach
    check(stat_clr_seen >= NS, $sformatf("SNS_STAT read clears seen: %0d", stat_clr_seen));
    check(peak_clr_seen >= 16, $sformatf("PEAK_CURR clears seen: %0d", peak_clr_seen));
    check(irq_high_seen > 0, "o_irq never high");
    check(set_and_clear_seen > 0, "no cause set in the cycle of its clear");

    $display("NS %0d, NC %0d", NS, NC);
    $display("dpc_unit_regfile: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "DPC register-file bench failed");
    $finish;
  end

endmodule
