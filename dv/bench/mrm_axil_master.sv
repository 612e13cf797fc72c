// =============================================================================
// mrm_axil_master.sv : AXI4-Lite master with seeded random timing
// =============================================================================

module mrm_axil_master
  import mrm_axil_pkg::*;
  import mrm_bench_pkg::*;
#(
    parameter stream_e BUS_STREAM     = STREAM_STIM,
    parameter bit      ABORT_ON_RESET = 1'b0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_awvalid,
    input  logic        i_awready,
    output addr_t       o_awaddr,
    output logic  [2:0] o_awprot,
    output logic        o_wvalid,
    input  logic        i_wready,
    output data_t       o_wdata,
    output logic  [3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic  [1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output addr_t       o_araddr,
    output logic  [2:0] o_arprot,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  data_t       i_rdata,
    input  logic  [1:0] i_rresp
);

  // ---------------------------------------------------------------------------
  // Timing knobs
  // ---------------------------------------------------------------------------
  int unsigned max_valid_delay = 3;  // cycles before each valid
  int unsigned ready_percent = 60;  // chance of B and R ready per cycle
  int unsigned timeout_cycles = 2000;
  bit          zero_delay = 0;  // valid at once and ready held high

  // Handshake cycles and counts, read by the tests
  longint      cycle_r = 0;
  longint      aw_cycle = -1;
  longint      w_cycle = -1;
  longint      ar_cycle = -1;
  longint      b_rise_edge = -1;
  int unsigned write_count = 0;
  int unsigned read_count = 0;
  int unsigned abort_count = 0;

  // One transfer per direction at a time, whatever the number of callers
  bit          write_busy = 0;
  bit          read_busy = 0;

  always @(posedge i_clk) cycle_r <= cycle_r + 1;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_awprot  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_arprot  = '0;
    o_rready  = 1'b0;
  end

  task automatic draw_timing();
    max_valid_delay = random_below(5, BUS_STREAM);
    ready_percent   = 30 + random_below(71, BUS_STREAM);
  endtask

  function automatic int unsigned valid_delay();
    return zero_delay ? 0 : random_below(max_valid_delay + 1, BUS_STREAM);
  endfunction

  function automatic logic ready_draw();
    return zero_delay || (random_below(100, BUS_STREAM) < ready_percent);
  endfunction

  // A transfer goes on through reset unless ABORT_ON_RESET is set
  function automatic logic live();
    return !ABORT_ON_RESET || i_rst_n;
  endfunction

  function automatic string resp_name(input logic [1:0] resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_SLVERR: return "SLVERR";
      RESP_DECERR: return "DECERR";
      default:     return "EXOKAY";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  // With ABORT_ON_RESET a reset during the transfer drops the valids and ends
  // the task with aborted set, because the slave loses a pending response in
  // reset.
  task automatic write_raw(input addr_t addr, input data_t data, input logic [3:0] strb,
                           output logic [1:0] resp, output bit aborted);
    int unsigned waited;
    bit aw_done;
    bit w_done;
    bit timed_out;

    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    timed_out  = 0;
    aborted    = 0;
    resp       = RESP_SLVERR;

    fork
      begin : aw_channel
        repeat (valid_delay()) @(posedge i_clk);
        o_awaddr  <= addr;
        o_awprot  <= 3'(random_below(8, BUS_STREAM));
        o_awvalid <= 1'b1;
        waited  = 0;
        aw_done = 0;
        do begin
          @(posedge i_clk);
          aw_done = i_awready && live();
          waited++;
        end while (!aw_done && live() && waited < timeout_cycles);
        aw_cycle = cycle_r;
        o_awvalid <= 1'b0;
      end
      begin : w_channel
        int unsigned w_waited;
        repeat (valid_delay()) @(posedge i_clk);
        o_wdata  <= data;
        o_wstrb  <= strb;
        o_wvalid <= 1'b1;
        w_waited = 0;
        w_done   = 0;
        do begin
          @(posedge i_clk);
          w_done = i_wready && live();
          w_waited++;
        end while (!w_done && live() && w_waited < timeout_cycles);
        w_cycle = cycle_r;
        o_wvalid <= 1'b0;
      end
    join
    if (!live()) aborted = 1;
    else if (!aw_done || !w_done) timed_out = 1;

    // Response with random back-pressure
    waited = 0;
    b_rise_edge = -1;
    while (!aborted && !timed_out) begin
      o_bready <= ready_draw();
      @(posedge i_clk);
      if (i_bvalid && b_rise_edge < 0) b_rise_edge = cycle_r - 1;
      if (!live()) aborted = 1;
      else if (i_bvalid && o_bready) break;
      else if (++waited >= timeout_cycles) timed_out = 1;
    end
    resp = i_bresp;
    o_bready <= 1'b0;
    write_busy = 0;
    if (aborted) abort_count++;
    else write_count++;
    check(!timed_out, $sformatf("axi write 0x%03h timed out", addr));
  endtask

  task automatic write(input addr_t addr, input data_t data, input logic [3:0] strb,
                       input logic [1:0] exp_resp);
    logic [1:0] resp;
    bit aborted;
    write_raw(addr, data, strb, resp, aborted);
    check(aborted || resp == exp_resp, $sformatf(
          "axi write 0x%03h data 0x%08h strb %b: resp %s, expected %s",
          addr,
          data,
          strb,
          resp_name(
              resp
          ),
          resp_name(
              exp_resp
          )
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  task automatic read_raw(input addr_t addr, output data_t data, output logic [1:0] resp,
                          output bit aborted);
    int unsigned waited;
    bit ar_done;
    bit timed_out;

    while (read_busy) @(posedge i_clk);
    read_busy = 1;
    timed_out = 0;
    aborted   = 0;

    repeat (valid_delay()) @(posedge i_clk);
    o_araddr  <= addr;
    o_arprot  <= 3'(random_below(8, BUS_STREAM));
    o_arvalid <= 1'b1;
    waited  = 0;
    ar_done = 0;
    do begin
      @(posedge i_clk);
      ar_done = i_arready && live();
      waited++;
    end while (!ar_done && live() && waited < timeout_cycles);
    ar_cycle = cycle_r;
    o_arvalid <= 1'b0;
    if (!live()) aborted = 1;
    else if (!ar_done) timed_out = 1;

    waited = 0;
    while (!aborted && !timed_out) begin
      o_rready <= ready_draw();
      @(posedge i_clk);
      if (!live()) aborted = 1;
      else if (i_rvalid && o_rready) break;
      else if (++waited >= timeout_cycles) timed_out = 1;
    end
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
    read_busy = 0;
    if (aborted) abort_count++;
    else read_count++;
    check(!timed_out, $sformatf("axi read 0x%03h timed out", addr));
  endtask

  task automatic read(input addr_t addr, input logic [1:0] exp_resp, output data_t data);
    logic [1:0] resp;
    bit aborted;
    read_raw(addr, data, resp, aborted);
    check(aborted || resp == exp_resp, $sformatf(
          "axi read 0x%03h: resp %s, expected %s", addr, resp_name(resp), resp_name(exp_resp)));
  endtask

  // ---------------------------------------------------------------------------
  // Slave-side rules
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else check(0, "bvalid or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rvalid && !o_rready |=> i_rvalid && $stable(
      i_rdata
  ) && $stable(
      i_rresp
  ))
  else check(0, "rvalid, rdata or rresp changed before rready");

  // ---------------------------------------------------------------------------
  // Master-side rules
  // ---------------------------------------------------------------------------
  // The reset term is in the property rather than in disable iff, because
  // the reset input changes at the same edge and disable iff sees its new value
  a_awvalid_held :
  assert property (@(posedge i_clk)
      i_rst_n && o_awvalid && !i_awready |=> !i_rst_n || (o_awvalid && $stable(
      o_awaddr
  )))
  else check(0, "master dropped awvalid or moved awaddr before awready");

  a_wvalid_held :
  assert property (@(posedge i_clk)
      i_rst_n && o_wvalid && !i_wready |=>
      !i_rst_n || (o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  )))
  else check(0, "master dropped wvalid or moved wdata before wready");

  a_arvalid_held :
  assert property (@(posedge i_clk)
      i_rst_n && o_arvalid && !i_arready |=> !i_rst_n || (o_arvalid && $stable(
      o_araddr
  )))
  else check(0, "master dropped arvalid or moved araddr before arready");
`endif

endmodule
