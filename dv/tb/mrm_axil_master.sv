// =============================================================================
// mrm_axil_master.sv : AXI4-Lite master with random timing
// =============================================================================

module mrm_axil_master
  import mrm_reg_pkg::*;
  import mrm_tb_pkg::*;
(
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

  // Handshake cycles, read by the tests
  longint      cycle_r = 0;
  longint      aw_cycle = -1;
  longint      w_cycle = -1;
  longint      ar_cycle = -1;
  int unsigned write_count = 0;
  int unsigned read_count = 0;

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

  function automatic int unsigned valid_delay();
    return zero_delay ? 0 : random_below(max_valid_delay + 1);
  endfunction

  function automatic logic ready_draw();
    return zero_delay || (random_below(100) < ready_percent);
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
  task automatic write(input addr_t addr, input data_t data, input logic [3:0] strb,
                       input logic [1:0] exp_resp);
    int unsigned waited;
    logic [1:0] resp;
    bit timed_out;

    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    timed_out  = 0;
    fork
      begin : aw_channel
        repeat (valid_delay()) @(posedge i_clk);
        o_awaddr  <= addr;
        o_awprot  <= 3'(random_below(8));
        o_awvalid <= 1'b1;
        waited = 0;
        do begin
          @(posedge i_clk);
          waited++;
        end while (!i_awready && waited < timeout_cycles);
        if (!i_awready) timed_out = 1;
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
        do begin
          @(posedge i_clk);
          w_waited++;
        end while (!i_wready && w_waited < timeout_cycles);
        if (!i_wready) timed_out = 1;
        w_cycle = cycle_r;
        o_wvalid <= 1'b0;
      end
    join

    // Response with random back-pressure
    waited = 0;
    forever begin
      o_bready <= ready_draw();
      @(posedge i_clk);
      if (i_bvalid && o_bready) break;
      waited++;
      if (waited >= timeout_cycles) begin
        timed_out = 1;
        break;
      end
    end
    resp = i_bresp;
    o_bready <= 1'b0;
    write_count++;
    write_busy = 0;
    check(!timed_out, $sformatf("axi write 0x%03h timed out", addr));
    check(timed_out || resp == exp_resp, $sformatf(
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
  task automatic read(input addr_t addr, input logic [1:0] exp_resp, output data_t data);
    int unsigned waited;
    logic [1:0] resp;
    bit timed_out;

    while (read_busy) @(posedge i_clk);
    read_busy = 1;
    timed_out = 0;
    repeat (valid_delay()) @(posedge i_clk);
    o_araddr  <= addr;
    o_arprot  <= 3'(random_below(8));
    o_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_arready && waited < timeout_cycles);
    if (!i_arready) timed_out = 1;
    ar_cycle = cycle_r;
    o_arvalid <= 1'b0;

    waited = 0;
    forever begin
      o_rready <= ready_draw();
      @(posedge i_clk);
      if (i_rvalid && o_rready) break;
      waited++;
      if (waited >= timeout_cycles) begin
        timed_out = 1;
        break;
      end
    end
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
    read_count++;
    read_busy = 0;
    check(!timed_out, $sformatf("axi read 0x%03h timed out", addr));
    check(timed_out || resp == exp_resp, $sformatf(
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
`endif

endmodule
