// =============================================================================
// fv_axil_slave.sv : bus slave response and handshake properties
// =============================================================================

module fv_axil_slave
  import mrm_reg_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    // Master
    input logic        i_awvalid,
    input addr_t       i_awaddr,
    input logic  [2:0] i_awprot,
    input logic        i_wvalid,
    input data_t       i_wdata,
    input logic  [3:0] i_wstrb,
    input logic        i_bready,
    input logic        i_arvalid,
    input addr_t       i_araddr,
    input logic  [2:0] i_arprot,
    input logic        i_rready,
    // Register file stub, answers an open request when go is high
    input logic        i_wr_go,
    input logic  [1:0] i_wr_resp,
    input logic        i_rd_go,
    input data_t       i_rd_data,
    input logic  [1:0] i_rd_resp
);

  logic        awready;
  logic        wready;
  logic        bvalid;
  logic  [1:0] bresp;
  logic        arready;
  logic        rvalid;
  data_t       rdata;
  logic  [1:0] rresp;
  logic        wr_req;
  addr_t       wr_addr;
  data_t       wr_data;
  logic  [3:0] wr_strb;
  logic        wr_done;
  logic        rd_req;
  addr_t       rd_addr;
  logic        rd_done;

  mrm_axil_slave u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(i_awvalid),
      .o_awready(awready),
      .i_awaddr (i_awaddr),
      .i_awprot (i_awprot),
      .i_wvalid (i_wvalid),
      .o_wready (wready),
      .i_wdata  (i_wdata),
      .i_wstrb  (i_wstrb),
      .o_bvalid (bvalid),
      .i_bready (i_bready),
      .o_bresp  (bresp),
      .i_arvalid(i_arvalid),
      .o_arready(arready),
      .i_araddr (i_araddr),
      .i_arprot (i_arprot),
      .o_rvalid (rvalid),
      .i_rready (i_rready),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_wr_req (wr_req),
      .o_wr_addr(wr_addr),
      .o_wr_data(wr_data),
      .o_wr_strb(wr_strb),
      .i_wr_done(wr_done),
      .i_wr_resp(i_wr_resp),
      .o_rd_req (rd_req),
      .o_rd_addr(rd_addr),
      .i_rd_done(rd_done),
      .i_rd_data(i_rd_data),
      .i_rd_resp(i_rd_resp)
  );

  // ---------------------------------------------------------------------------
  // Register file stub
  // ---------------------------------------------------------------------------
  logic wr_pend_r;
  logic rd_pend_r;

  assign wr_done = wr_pend_r && i_wr_go;
  assign rd_done = rd_pend_r && i_rd_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
      rd_pend_r <= 1'b0;
    end else begin
      if (wr_req) begin
        wr_pend_r <= 1'b1;
      end else if (wr_done) begin
        wr_pend_r <= 1'b0;
      end
      if (rd_req) begin
        rd_pend_r <= 1'b1;
      end else if (rd_done) begin
        rd_pend_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer bookkeeping
  // ---------------------------------------------------------------------------
  // A transfer is open from its acceptance to the handshake of its response
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = i_awvalid && awready;
  assign w_fire  = i_wvalid && wready;
  assign b_fire  = bvalid && i_bready;
  assign ar_fire = i_arvalid && arready;
  assign r_fire  = rvalid && i_rready;

  logic  [1:0] aw_open_r;
  logic  [1:0] w_open_r;
  logic  [1:0] ar_open_r;
  logic        wr_asked_r;
  logic        wr_owed_r;
  logic        rd_asked_r;
  logic        rd_owed_r;
  addr_t       awaddr_r;
  data_t       wdata_r;
  logic  [3:0] wstrb_r;
  addr_t       araddr_r;
  logic  [1:0] wr_resp_r;
  data_t       rd_data_r;
  logic  [1:0] rd_resp_r;
  logic        wr_both;
  logic        rd_open;
  logic        wr_complete;

  assign wr_both     = (aw_open_r == 2'd1) && (w_open_r == 2'd1);
  assign rd_open     = (ar_open_r == 2'd1);
  assign wr_complete = !wr_both && (aw_fire || aw_open_r == 2'd1) && (w_fire || w_open_r == 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r  <= '0;
      w_open_r   <= '0;
      ar_open_r  <= '0;
      wr_asked_r <= 1'b0;
      wr_owed_r  <= 1'b0;
      rd_asked_r <= 1'b0;
      rd_owed_r  <= 1'b0;
    end else begin
      aw_open_r <= aw_open_r + 2'(aw_fire) - 2'(b_fire);
      w_open_r  <= w_open_r + 2'(w_fire) - 2'(b_fire);
      ar_open_r <= ar_open_r + 2'(ar_fire) - 2'(r_fire);

      if (b_fire) begin
        wr_asked_r <= 1'b0;
      end else if (wr_req) begin
        wr_asked_r <= 1'b1;
      end
      if (b_fire) begin
        wr_owed_r <= 1'b0;
      end else if (wr_done) begin
        wr_owed_r <= 1'b1;
      end
      if (r_fire) begin
        rd_asked_r <= 1'b0;
      end else if (rd_req) begin
        rd_asked_r <= 1'b1;
      end
      if (r_fire) begin
        rd_owed_r <= 1'b0;
      end else if (rd_done) begin
        rd_owed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      awaddr_r <= i_awaddr;
    end
    if (w_fire) begin
      wdata_r <= i_wdata;
      wstrb_r <= i_wstrb;
    end
    if (ar_fire) begin
      araddr_r <= i_araddr;
    end
    if (wr_done) begin
      wr_resp_r <= i_wr_resp;
    end
    if (rd_done) begin
      rd_data_r <= i_rd_data;
      rd_resp_r <= i_rd_resp;
    end
  end

  // Forwarding steps one cycle back, for the progress checks
  logic wr_complete_r;
  logic wr_done_r;
  logic ar_fire_r;
  logic rd_done_r;

  always_ff @(posedge i_clk) begin
    wr_complete_r <= i_rst_n && wr_complete;
    wr_done_r     <= i_rst_n && wr_done;
    ar_fire_r     <= i_rst_n && ar_fire;
    rd_done_r     <= i_rst_n && rd_done;
  end

  // Response state one cycle back, for the hold checks
  logic        b_stall_r;
  logic  [1:0] bresp_last_r;
  logic        r_stall_r;
  data_t       rdata_last_r;
  logic  [1:0] rresp_last_r;

  always_ff @(posedge i_clk) begin
    b_stall_r    <= i_rst_n && bvalid && !i_bready;
    bresp_last_r <= bresp;
    r_stall_r    <= i_rst_n && rvalid && !i_rready;
    rdata_last_r <= rdata;
    rresp_last_r <= rresp;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic write_single;
  logic write_request;
  logic write_response;
  logic write_progress;
  logic read_single;
  logic read_request;
  logic read_response;
  logic read_progress;
  logic reset_idle;

  assign write_single = (aw_open_r <= 2'd1) && (w_open_r <= 2'd1) && (!b_fire || wr_both);
  assign write_request = !wr_req || (wr_both && !wr_asked_r && wr_addr == awaddr_r &&
                                     wr_data == wdata_r && wr_strb == wstrb_r);
  assign write_response = !bvalid || (wr_both && wr_owed_r && bresp == wr_resp_r);
  assign read_single = (ar_open_r <= 2'd1) && (!r_fire || rd_open);
  assign read_request = !rd_req || (rd_open && !rd_asked_r && rd_addr == araddr_r);
  assign read_response = !rvalid || (rd_open && rd_owed_r && rdata == rd_data_r &&
                                     rresp == rd_resp_r);
  assign write_progress = (wr_req == wr_complete_r) && (!wr_done_r || bvalid);
  assign read_progress = (rd_req == ar_fire_r) && (!rd_done_r || rvalid);
  assign reset_idle = i_rst_n || (!awready && !wready && !arready && !bvalid && !rvalid);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  a_write_single :
  assert property (@(posedge i_clk) init_r || write_single);
  a_write_request :
  assert property (@(posedge i_clk) init_r || write_request);
  a_write_response :
  assert property (@(posedge i_clk) init_r || write_response);
  a_write_progress :
  assert property (@(posedge i_clk) init_r || !i_rst_n || write_progress);
  a_read_single :
  assert property (@(posedge i_clk) init_r || read_single);
  a_read_request :
  assert property (@(posedge i_clk) init_r || read_request);
  a_read_response :
  assert property (@(posedge i_clk) init_r || read_response);
  a_read_progress :
  assert property (@(posedge i_clk) init_r || !i_rst_n || read_progress);
  a_b_hold :
  assert property (@(posedge i_clk)
      init_r || !b_stall_r || !i_rst_n || (bvalid && bresp == bresp_last_r));
  a_r_hold :
  assert property (@(posedge i_clk)
      init_r || !r_stall_r || !i_rst_n ||
      (rvalid && rdata == rdata_last_r && rresp == rresp_last_r));
  a_reset_idle :
  assert property (@(posedge i_clk) reset_idle);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[11];
  int unsigned hits [11];

  a_write_single :
  assert property (write_single)
  else fails[0]++;
  a_aw_blocked :
  assert property (aw_fire |=> !awready until b_fire)
  else fails[0]++;
  a_w_blocked :
  assert property (w_fire |=> !wready until b_fire)
  else fails[0]++;
  a_write_request :
  assert property (wr_req |-> write_request)
  else fails[1]++;
  a_write_response :
  assert property (bvalid |-> write_response)
  else fails[2]++;
  a_write_progress :
  assert property (wr_complete |=> wr_req)
  else fails[3]++;
  a_write_forward :
  assert property (wr_req |-> $past(wr_complete))
  else fails[3]++;
  a_write_answer :
  assert property (wr_done |=> bvalid)
  else fails[3]++;
  a_read_single :
  assert property (read_single)
  else fails[4]++;
  a_ar_blocked :
  assert property (ar_fire |=> !arready until r_fire)
  else fails[4]++;
  a_read_request :
  assert property (rd_req |-> read_request)
  else fails[5]++;
  a_read_response :
  assert property (rvalid |-> read_response)
  else fails[6]++;
  a_read_progress :
  assert property (ar_fire |=> rd_req)
  else fails[7]++;
  a_read_forward :
  assert property (rd_req |-> $past(ar_fire))
  else fails[7]++;
  a_read_answer :
  assert property (rd_done |=> rvalid)
  else fails[7]++;
  a_b_hold :
  assert property (bvalid && !i_bready |=> bvalid && $stable(bresp))
  else fails[8]++;
  a_r_hold :
  assert property (rvalid && !i_rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else fails[9]++;
  a_reset_idle :
  assert property (disable iff (1'b0) !i_rst_n |-> !awready && !wready && !arready &&
                   !bvalid && !rvalid)
  else fails[10]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      hits[0] += 32'(b_fire);
      hits[1] += 32'(wr_req);
      hits[2] += 32'(b_fire);
      hits[3] += 32'(wr_complete);
      hits[4] += 32'(r_fire);
      hits[5] += 32'(rd_req);
      hits[6] += 32'(r_fire);
      hits[7] += 32'(ar_fire);
      hits[8] += 32'(bvalid && !i_bready);
      hits[9] += 32'(rvalid && !i_rready);
    end else begin
      hits[10] += 1;
    end
  end
`endif

endmodule
