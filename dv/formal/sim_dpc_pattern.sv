// =============================================================================
// sim_dpc_pattern.sv : issue-enable window properties under random levels
// =============================================================================

module sim_dpc_pattern;
  import mrm_dpc_pkg::*;

  localparam int CYCLES = 40_000;
  localparam int NPROP = 5;
  localparam int NSET = 2;
  localparam int NC_BLOCK = 16;
  localparam int NC_SMALL = 2;
  localparam string PROP_NAME[NPROP] = '{
      "a_window",
      "a_limit",
      "a_pattern",
      "a_spread",
      "a_helper"
  };
  localparam string SET_NAME[NSET] = '{"nc16", "nc2"};

  logic                  clk;
  logic                  rst_n;
  level_t [NC_BLOCK-1:0] level;

  initial clk = 1'b0;
  always #1 clk = !clk;

  fv_dpc_pattern #(
      .NC(NC_BLOCK)
  ) u_block (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_level_nxt(level)
  );

  fv_dpc_pattern #(
      .NC(NC_SMALL)
  ) u_small (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_level_nxt(level[NC_SMALL-1:0])
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Levels are held for runs of random length, often longer than one window,
  // either one level for every cluster or a level of its own for each.
  function automatic level_t draw_level();
    unique case ($urandom % 8)
      0: return '0;
      1: return level_t'(LEVEL_MAX);
      2: return level_t'(LEVEL_MAX - 1);
      3: return level_t'(1);
      default: return level_t'($urandom % (LEVEL_MAX + 1));
    endcase
  endfunction

  initial begin
    int hold;

    rst_n = 1'b0;
    level = '0;
    hold  = 0;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom % 15000) != 0;
      if (hold == 0) begin
        hold = ($urandom % 4 == 0) ? 1 + $urandom % 40 : 256 + $urandom % 600;
        if ($urandom % 2 == 0) begin
          level = {NC_BLOCK{draw_level()}};
        end else begin
          for (int c = 0; c < NC_BLOCK; c++) begin
            level[c] = draw_level();
          end
        end
      end
      hold--;
      @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    report();
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  task automatic report();
    int unsigned fails  [NSET][NPROP];
    int unsigned hits   [NSET][NPROP];
    int          passed;
    int          failed;

    for (int k = 0; k < NPROP; k++) begin
      fails[0][k] = u_block.fails[k];
      hits[0][k]  = u_block.hits[k];
      fails[1][k] = u_small.fails[k];
      hits[1][k]  = u_small.hits[k];
    end

    passed = 0;
    failed = 0;
    for (int s = 0; s < NSET; s++) begin
      for (int k = 0; k < NPROP; k++) begin
        if (fails[s][k] == 0 && hits[s][k] != 0) begin
          passed++;
          $display("PASS %s %s %0d attempts", SET_NAME[s], PROP_NAME[k], hits[s][k]);
        end else begin
          failed++;
          $display("FAIL %s %s %0d attempts, %0d failures", SET_NAME[s], PROP_NAME[k], hits[s][k],
                   fails[s][k]);
        end
      end
    end

    if (failed != 0) begin
      $fatal(1, "%0d passed, %0d failed", passed, failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  endtask

endmodule
