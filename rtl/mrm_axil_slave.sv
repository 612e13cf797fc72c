// =============================================================================
// mrm_axil_slave.sv : AXI4-Lite slave front end
// =============================================================================

module mrm_axil_slave
  import mrm_reg_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // AXI4-Lite
    input  logic        i_awvalid,
    output logic        o_awready,
    input  addr_t       i_awaddr,
    input  logic [2:0]  i_awprot,
    input  logic        i_wvalid,
    output logic        o_wready,
    input  data_t       i_wdata,
    input  logic [3:0]  i_wstrb,
    output logic        o_bvalid,
    input  logic        i_bready,
    output logic [1:0]  o_bresp,
    input  logic        i_arvalid,
    output logic        o_arready,
    input  addr_t       i_araddr,
    input  logic [2:0]  i_arprot,
    output logic        o_rvalid,
    input  logic        i_rready,
    output data_t       o_rdata,
    output logic [1:0]  o_rresp,
    // Register file
    output logic        o_wr_req,
    output addr_t       o_wr_addr,
    output data_t       o_wr_data,
    output logic [3:0]  o_wr_strb,
    input  logic        i_wr_done,
    input  logic [1:0]  i_wr_resp,
    output logic        o_rd_req,
    output addr_t       o_rd_addr,
    input  logic        i_rd_done,
    input  data_t       i_rd_data,
    input  logic [1:0]  i_rd_resp
);

endmodule
