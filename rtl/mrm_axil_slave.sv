// =============================================================================
// mrm_axil_slave.sv : AXI4-Lite slave front end
// =============================================================================

module mrm_axil_slave
  import mrm_axil_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // AXI4-Lite
    input  logic        i_awvalid,
    output logic        o_awready,
    input  addr_t       i_awaddr,
    input  logic  [2:0] i_awprot,
    input  logic        i_wvalid,
    output logic        o_wready,
    input  data_t       i_wdata,
    input  logic  [3:0] i_wstrb,
    output logic        o_bvalid,
    input  logic        i_bready,
    output logic  [1:0] o_bresp,
    input  logic        i_arvalid,
    output logic        o_arready,
    input  addr_t       i_araddr,
    input  logic  [2:0] i_arprot,
    output logic        o_rvalid,
    input  logic        i_rready,
    output data_t       o_rdata,
    output logic  [1:0] o_rresp,
    // Register file
    output logic        o_wr_req,
    output addr_t       o_wr_addr,
    output data_t       o_wr_data,
    output logic  [3:0] o_wr_strb,
    input  logic        i_wr_done,
    input  logic  [1:0] i_wr_resp,
    output logic        o_rd_req,
    output addr_t       o_rd_addr,
    input  logic        i_rd_done,
    input  data_t       i_rd_data,
    input  logic  [1:0] i_rd_resp
);

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  // Address and data stay held until the response is taken, which keeps one
  // write in progress and keeps both ready lines low until then.
  logic        aw_held_r;
  logic        w_held_r;
  logic        wr_sent_r;
  logic        wr_req_r;
  logic        bvalid_r;
  logic  [1:0] bresp_r;
  addr_t       wr_addr_r;
  data_t       wr_data_r;
  logic  [3:0] wr_strb_r;
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        wr_start;

  assign o_awready = i_rst_n & ~aw_held_r;
  assign o_wready  = i_rst_n & ~w_held_r;
  assign o_bvalid  = i_rst_n & bvalid_r;
  assign o_bresp   = bresp_r;

  assign aw_fire   = i_awvalid & o_awready;
  assign w_fire    = i_wvalid & o_wready;
  assign b_fire    = o_bvalid & i_bready;
  assign wr_start  = (aw_held_r | aw_fire) & (w_held_r | w_fire) & ~wr_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      wr_sent_r <= 1'b0;
      wr_req_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
      wr_addr_r <= '0;
      wr_data_r <= '0;
      wr_strb_r <= '0;
    end else begin
      wr_req_r <= wr_start;

      if (aw_fire) begin
        wr_addr_r <= i_awaddr;
      end
      if (w_fire) begin
        wr_data_r <= i_wdata;
        wr_strb_r <= i_wstrb;
      end

      if (b_fire) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        wr_sent_r <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_held_r <= 1'b1;
        end
        if (w_fire) begin
          w_held_r <= 1'b1;
        end
        if (wr_start) begin
          wr_sent_r <= 1'b1;
        end
      end

      if (i_wr_done) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_resp;
      end else if (b_fire) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  assign o_wr_req  = wr_req_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_strb = wr_strb_r;

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic        ar_held_r;
  logic        rd_req_r;
  logic        rvalid_r;
  logic  [1:0] rresp_r;
  addr_t       rd_addr_r;
  data_t       rdata_r;
  logic        ar_fire;
  logic        r_fire;

  assign o_arready = i_rst_n & ~ar_held_r;
  assign o_rvalid  = i_rst_n & rvalid_r;
  assign o_rdata   = rdata_r;
  assign o_rresp   = rresp_r;

  assign ar_fire   = i_arvalid & o_arready;
  assign r_fire    = o_rvalid & i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      rd_req_r  <= 1'b0;
      rvalid_r  <= 1'b0;
      rresp_r   <= RESP_OKAY;
      rd_addr_r <= '0;
      rdata_r   <= '0;
    end else begin
      rd_req_r <= ar_fire;

      if (ar_fire) begin
        rd_addr_r <= i_araddr;
      end

      if (ar_fire) begin
        ar_held_r <= 1'b1;
      end else if (r_fire) begin
        ar_held_r <= 1'b0;
      end

      if (i_rd_done) begin
        rvalid_r <= 1'b1;
        rresp_r  <= i_rd_resp;
        rdata_r  <= i_rd_data;
      end else if (r_fire) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_rd_req  = rd_req_r;
  assign o_rd_addr = rd_addr_r;

  // Protection attributes are not used
  logic prot_unused;

  assign prot_unused = ^{i_awprot, i_arprot};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic wr_open_r;
  logic rd_open_r;
  logic aw_wait;
  logic w_wait;
  logic ar_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_open_r <= 1'b0;
      rd_open_r <= 1'b0;
    end else begin
      if (o_wr_req) begin
        wr_open_r <= 1'b1;
      end else if (i_wr_done) begin
        wr_open_r <= 1'b0;
      end
      if (o_rd_req) begin
        rd_open_r <= 1'b1;
      end else if (i_rd_done) begin
        rd_open_r <= 1'b0;
      end
    end
  end

  // The reset term is sampled, so an attempt at the release edge is vacuous
  assign aw_wait = i_rst_n & i_awvalid & ~o_awready & ~aw_held_r;
  assign w_wait  = i_rst_n & i_wvalid & ~o_wready & ~w_held_r;
  assign ar_wait = i_rst_n & i_arvalid & ~o_arready & ~ar_held_r;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Master side
  a_aw_stable :
  assert property (aw_wait |=> i_awvalid && $stable(i_awaddr));
  a_w_stable :
  assert property (w_wait |=> i_wvalid && $stable(i_wdata) && $stable(i_wstrb));
  a_ar_stable :
  assert property (ar_wait |=> i_arvalid && $stable(i_araddr));

  // Slave side
  a_idle_in_reset :
  assert property (disable iff (1'b0)
      !i_rst_n |-> !o_awready && !o_wready && !o_arready && !o_bvalid && !o_rvalid);
  a_b_hold :
  assert property (o_bvalid && !i_bready |=> o_bvalid && $stable(o_bresp));
  a_r_hold :
  assert property (o_rvalid && !i_rready |=> o_rvalid && $stable(o_rdata) && $stable(o_rresp));
  a_one_write :
  assert property (o_bvalid |-> !o_awready && !o_wready);
  a_one_read :
  assert property (o_rvalid |-> !o_arready);

  // Register file side
  a_wr_req_single :
  assert property (o_wr_req |-> !wr_open_r && !o_bvalid);
  a_rd_req_single :
  assert property (o_rd_req |-> !rd_open_r && !o_rvalid);
  a_wr_done_owed :
  assert property (i_wr_done |-> wr_open_r);
  a_rd_done_owed :
  assert property (i_rd_done |-> rd_open_r);
`endif

endmodule
