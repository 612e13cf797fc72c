// =============================================================================
// mrm_dpc_model_checker.sv : DPC ports against the C model, every cycle
// =============================================================================

module mrm_dpc_model_checker
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_dpi_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_axil_awvalid,
    input logic            o_axil_awready,
    input addr_t           i_axil_awaddr,
    input logic            i_axil_wvalid,
    input logic            o_axil_wready,
    input data_t           i_axil_wdata,
    input logic   [   3:0] i_axil_wstrb,
    input logic            o_axil_bvalid,
    input logic            i_axil_bready,
    input logic   [   1:0] o_axil_bresp,
    input logic            i_axil_arvalid,
    input logic            o_axil_arready,
    input addr_t           i_axil_araddr,
    input logic            o_axil_rvalid,
    input logic            i_axil_rready,
    input data_t           o_axil_rdata,
    input logic   [   1:0] o_axil_rresp,
    input logic   [NS-1:0] i_sns_valid,
    input code_t  [NS-1:0] i_sns_code,
    input logic            i_tlm_valid,
    input volt_t           i_tlm_volt,
    input curr_t           i_tlm_curr,
    input logic            i_alert,
    input logic   [NC-1:0] o_issue_en,
    input level_t [NC-1:0] o_level,
    input logic            o_irq
);

  // The model runs two edges behind the ports. A write whose response rises
  // at edge t acts at edge t - 1, and the rise is first sampled at edge t + 1.
  localparam int DEPTH = 4;

  typedef struct {
    bit              rst_n;
    logic [NS-1:0]   sns_valid;
    longint          sns_code;
    bit              tlm_valid;
    int              tlm_volt;
    int              tlm_curr;
    bit              alert;
    logic [NC-1:0]   issue_en;
    level_t [NC-1:0] level;
    logic            irq;
  } sample_t;

  sample_t       history             [ DEPTH];
  longint        edge_count = 0;

  bit            compare_on = 0;

  // Bus requests between handshake and response
  addr_t         aw_queue            [     $];
  data_t         w_data_queue        [     $];
  logic    [3:0] w_strb_queue        [     $];
  addr_t         ar_queue            [     $];
  bit            bvalid_prev = 0;
  bit            bready_prev = 0;
  bit            rvalid_prev = 0;
  bit            rready_prev = 0;

  // Counts for the summary
  longint        cycles_compared = 0;
  longint        mismatch_cycles = 0;
  longint        first_mismatch = -1;
  int            writes_compared = 0;
  int            reads_compared = 0;
  int            commits_seen = 0;
  int            strobe_commits = 0;
  int            split_commits = 0;
  int            read_count          [addr_t];

  function automatic sample_t take_sample();
    sample_t sample;
    sample.rst_n     = i_rst_n === 1'b1;
    sample.sns_valid = i_sns_valid;
    sample.sns_code  = 0;
    for (int s = 0; s < NS; s++) sample.sns_code |= longint'(i_sns_code[s]) << (8 * s);
    sample.tlm_valid = i_tlm_valid === 1'b1;
    sample.tlm_volt  = int'(i_tlm_volt);
    sample.tlm_curr  = int'(i_tlm_curr);
    sample.alert     = i_alert === 1'b1;
    sample.issue_en  = o_issue_en;
    sample.level     = o_level;
    sample.irq       = o_irq;
    return sample;
  endfunction

  // ---------------------------------------------------------------------------
  // Accesses and step
  // ---------------------------------------------------------------------------
  function automatic void apply_read(input data_t rdata, input logic [1:0] rresp);
    addr_t addr;
    int    model_data;
    int    model_resp;
    if (ar_queue.size() == 0) begin
      check(0, "read response with no read request seen");
      return;
    end
    addr       = ar_queue.pop_front();
    model_resp = dpc_ref_read(int'(addr), model_data, 0);
    reads_compared++;
    check(int'(rresp) == model_resp, $sformatf(
          "read 0x%03h: resp %0d, model %0d", addr, rresp, model_resp));
    if (model_resp == int'(RESP_OKAY))
      check(rdata === data_t'(model_data), $sformatf(
            "read 0x%03h: 0x%08h, model 0x%08h", addr, rdata, data_t'(model_data)));
  endfunction

  function automatic void apply_write(input logic [1:0] bresp);
    addr_t addr;
    data_t data;
    logic [3:0] strb;
    int model_resp;
    if (aw_queue.size() == 0 || w_data_queue.size() == 0) begin
      check(0, "write response with no write request seen");
      return;
    end
    addr       = aw_queue.pop_front();
    data       = w_data_queue.pop_front();
    strb       = w_strb_queue.pop_front();
    model_resp = dpc_ref_write(int'(addr), int'(data), int'(strb), 0);
    writes_compared++;
    check(
        int'(bresp) == model_resp, $sformatf(
        "write 0x%03h data 0x%08h strb %b: resp %0d, model %0d", addr, data, strb, bresp, model_resp
        ));
  endfunction

  function automatic void compare_outputs(input sample_t dut, input longint at_edge);
    bit ok;
    int model_en;
    string text;
    ok       = 1;
    model_en = dpc_ref_issue_en();
    text     = "";
    for (int c = 0; c < NC; c++) begin
      if (dut.level[c] !== level_t'(dpc_ref_level(c))) begin
        ok   = 0;
        text = {text, $sformatf(" level[%0d] %0d model %0d", c, dut.level[c], dpc_ref_level(c))};
      end
    end
    if (dut.issue_en !== NC'(model_en)) begin
      ok   = 0;
      text = {text, $sformatf(" issue_en %h model %h", dut.issue_en, NC'(model_en))};
    end
    if (dut.irq !== (dpc_ref_irq() != 0)) begin
      ok   = 0;
      text = {text, $sformatf(" irq %b model %0d", dut.irq, dpc_ref_irq())};
    end
    cycles_compared++;
    if (!ok) begin
      mismatch_cycles++;
      if (first_mismatch < 0) first_mismatch = at_edge;
    end
    if (ok) pass_count++;
    else check(0, $sformatf("edge %0d:%s", at_edge, text));
  endfunction

  always @(posedge i_clk) begin
    sample_t now;
    sample_t stepped;
    sample_t after;
    bit new_b;
    bit new_r;

    now = take_sample();
    history[edge_count%DEPTH] = now;

    // Responses that rose at the previous edge
    new_b = o_axil_bvalid === 1'b1 && (!bvalid_prev || bready_prev);
    new_r = o_axil_rvalid === 1'b1 && (!rvalid_prev || rready_prev);

    if (edge_count >= 2) begin
      if (new_r) apply_read(o_axil_rdata, o_axil_rresp);
      if (new_b) apply_write(o_axil_bresp);

      stepped = history[(edge_count-2)%DEPTH];
      dpc_ref_step(int'(stepped.rst_n), int'(stepped.sns_valid), stepped.sns_code,
                   int'(stepped.tlm_valid), stepped.tlm_volt, stepped.tlm_curr,
                   int'(stepped.alert));
      if (dpc_ref_committed() != 0) begin
        commits_seen++;
        if (dpc_ref_commit_kind() == 1) strobe_commits++;
        else split_commits++;
      end

      // The first compared edge is the third, when the reset has reached
      // every flop of the ports
      after = history[(edge_count-1)%DEPTH];
      if (compare_on || edge_count >= 4) begin
        compare_on = 1;
        compare_outputs(after, edge_count - 2);
      end
    end

    // Requests accepted at this edge
    if (now.rst_n) begin
      if (i_axil_awvalid && o_axil_awready) aw_queue.push_back(i_axil_awaddr);
      if (i_axil_wvalid && o_axil_wready) begin
        w_data_queue.push_back(i_axil_wdata);
        w_strb_queue.push_back(i_axil_wstrb);
      end
      if (i_axil_arvalid && o_axil_arready) ar_queue.push_back(i_axil_araddr);
    end else begin
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      ar_queue.delete();
    end

    bvalid_prev = o_axil_bvalid === 1'b1;
    bready_prev = i_axil_bready === 1'b1;
    rvalid_prev = o_axil_rvalid === 1'b1;
    rready_prev = i_axil_rready === 1'b1;
    edge_count++;
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function automatic void report(input string test);
    figure(test, "model_cycles", $sformatf("%0d", cycles_compared));
    figure(test, "model_mismatch_cycles", $sformatf("%0d", mismatch_cycles));
    figure(test, "model_first_mismatch_edge", $sformatf("%0d", first_mismatch));
    figure(test, "model_writes", $sformatf("%0d", writes_compared));
    figure(test, "model_reads", $sformatf("%0d", reads_compared));
    figure(test, "model_commits", $sformatf(
           "%0d strobe %0d split %0d", commits_seen, strobe_commits, split_commits));
  endfunction

endmodule
