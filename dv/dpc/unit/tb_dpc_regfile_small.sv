// =============================================================================
// tb_dpc_regfile_small.sv : register-file bench with absent sensors and clusters
// =============================================================================

module tb_dpc_regfile_small;

  tb_dpc_regfile #(
      .NS(3),
      .NC(4)
  ) u_bench ();

endmodule
