// =============================================================================
// mrm_dpc_tests_size.sv : DPC register map at the built size
// =============================================================================

module mrm_dpc_tests_size
  import mrm_axil_pkg::*;
  import mrm_dpc_pkg::*;
  import mrm_dpc_reg_pkg::*;
  import mrm_dpc_dpi_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input logic i_clk
);

  localparam int CAUSE_BITS = 15;

  // Cycles in which the port checker judges the outputs
  longint port_cycles = 0;
  always @(posedge i_clk) if (tb_dpc.u_ports.running) port_cycles++;

  function automatic bit own_test(input string name);
    return name inside {"size_map"};
  endfunction

  task automatic run(input string name);
    case (name)
      "size_map": size_map();
      default:    check(0, $sformatf("test %s not in this group", name));
    endcase
  endtask

  function automatic data_t low_ones(input int count);
    return data_t'((longint'(1) << count) - 1);
  endfunction

  task automatic decerr_both(input addr_t addr, input string what);
    data_t data;
    tb_dpc.u_lib.wr_expect(addr, 32'hFFFF_FFFF, RESP_DECERR);
    tb_dpc.u_lib.rd_expect(addr, RESP_DECERR, data);
  endtask

  // ===========================================================================
  // Sizes of the bench, map above the size and shared registers
  // ===========================================================================
  task automatic size_map();
    data_t data;
    bit    reached;

    // Every part of the bench at the size of the block
    figure("size_map", "sizes", $sformatf("NS %0d NC %0d", NS, NC));
    check(dpc_ref_get("ns", 0) == NS, $sformatf("model built with NS %0d", dpc_ref_get("ns", 0)));
    check(dpc_ref_get("nc", 0) == NC, $sformatf("model built with NC %0d", dpc_ref_get("nc", 0)));
    // The netlist has no parameters and bit-blasted ports
`ifndef GATE_LEVEL
    check($size(tb_dpc.u_dut.o_level) == NC && $size(tb_dpc.u_dut.i_sns_code) == NS,
          "block ports at the size");
`endif
    check($size(tb_dpc.u_ports.o_level) == NC, "port checker at NC");
    check($size(tb_dpc.u_model.o_level) == NC && $size(tb_dpc.u_model.i_sns_code) == NS,
          "model checker at the size");
    check($size(tb_dpc.u_drv.o_sns_code) == NS, "drivers at NS");

    // Registers of a sensor at or above NS and of a cluster at or above NC
    for (int s = NS; s < NS_MAX; s++) begin
      decerr_both(tb_dpc.u_lib.a_offset(s), $sformatf("OFFSET%0d", s));
      decerr_both(tb_dpc.u_lib.a_sns_stat(s), $sformatf("SNS_STAT%0d", s));
    end
    for (int c = NC; c < NC_MAX; c++) begin
      decerr_both(tb_dpc.u_lib.a_cluster(c), $sformatf("CLUSTER%0d", c));
      decerr_both(tb_dpc.u_lib.a_level(c), $sformatf("LEVEL%0d", c));
      decerr_both(tb_dpc.u_lib.a_blocked_lo(c), $sformatf("BLOCKED_LO%0d", c));
      decerr_both(tb_dpc.u_lib.a_blocked_lo(c) + 4, $sformatf("BLOCKED_HI%0d", c));
    end

    // The last sensor and cluster inside the size are in the map
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(NS - 1), 32'h0000_0005);
    tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_offset(NS - 1), 32'h0000_0005, "last OFFSET");
    tb_dpc.u_lib.wr(tb_dpc.u_lib.a_offset(NS - 1), 32'h0);
    tb_dpc.u_lib.rd(tb_dpc.u_lib.a_sns_stat(NS - 1), data);
    tb_dpc.u_lib.rd(tb_dpc.u_lib.a_level(NC - 1), data);
    tb_dpc.u_lib.rd(tb_dpc.u_lib.a_blocked_lo(NC - 1), data);

    // Bits of shared registers above the size read zero
    tb_dpc.u_lib.wr(DA_SNS_EN, 32'hFFFF_FFFF);
    tb_dpc.u_lib.rd_check(DA_SNS_EN, low_ones(NS), "SNS_EN above NS");
    tb_dpc.u_lib.wr(DA_CLASS_MAP, 32'hFFFF_FFFF);
    tb_dpc.u_lib.rd_check(DA_CLASS_MAP, low_ones(2 * NC), "CLASS_MAP above NC");
    tb_dpc.u_lib.wr(DA_CLASS_MAP, 32'h0);
    tb_dpc.u_lib.wr(DA_IRQ_EN, low_ones(CAUSE_BITS));
    tb_dpc.u_lib.rd_check(DA_IRQ_EN, low_ones(CAUSE_BITS) & ~data_t'(8'hFF) | low_ones(NS),
                          "IRQ_EN above NS");
    tb_dpc.u_lib.wr(DA_IRQ_EN, 32'h0);
    for (int c = 0; c < NC; c++) begin
      tb_dpc.u_lib.wr(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(8'hFF, 0));
      tb_dpc.u_lib.rd_check(tb_dpc.u_lib.a_cluster(c), tb_dpc.u_lib.cluster_word(
                            int'(low_ones(NS)), 0), $sformatf("CLUSTER%0d MASK above NS", c));
    end

    // Every sensor stale: causes and status only below NS
    tb_dpc.u_lib.release_setup(0, 256, 1);
    tb_dpc.u_lib.wr(DA_STALE_CFG, data_t'((2 << STALE_SEV_LO) | 20));
    tb_dpc.u_drv.sensors_set(150, 0);
    tb_dpc.u_lib.wr(DA_CTRL, 32'h3);
    tb_dpc.u_lib.wait_all_level(int'(RST_LVL2), 200, reached);
    check(reached, "every cluster at SEV_LEVEL2 with every sensor stale");
    tb_dpc.u_lib.rd_check(DA_CAUSE, low_ones(NS), "SNS_STALE causes", 32'h0000_00FF);
    tb_dpc.u_lib.rd_check(DA_STATUS, data_t'(low_ones(NS) << STATUS_SNS_STALE), "STATUS.SNS_STALE",
                          32'h0000_FF00);
    tb_dpc.u_lib.wr(DA_CAUSE, 32'hFFFF_FFFF);
    tb_dpc.u_lib.rd_check(DA_CAUSE, 32'h0, "causes cleared", 32'h0000_00FF);
    tb_dpc.u_drv.sensors_set(150, 1);
    tb_dpc.u_lib.wait_all_level(0, 100, reached);
    check(reached, "every cluster back at 0");

    figure("size_map", "port_checker_cycles", $sformatf("%0d", port_cycles));
    check(port_cycles > 100, "port checker running");
  endtask

endmodule
