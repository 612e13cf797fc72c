// =============================================================================
// mrm_comp_coef.sv : compensator coefficient banks and commit staging
// =============================================================================

module mrm_comp_coef
  import mrm_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  coef_set_t i_shadow,
    input  logic      i_commit,
    input  bank_t     i_commit_bank,
    input  logic      i_bank_change,
    input  bank_t     i_bank,
    input  logic      i_closed,
    input  logic      i_arm,
    input  logic      i_boundary,
    output coef_set_t o_coef,
    output coef_t     o_g_prev,
    output logic      o_reinit,
    output logic      o_pending
);

  coef_set_t [NBANK-1:0] bank_r;
  bank_t                 active_r;

  // Staged commit
  coef_set_t             staged_r;
  bank_t                 staged_bank_r;
  logic                  commit_pending_r;
  logic                  commit_armed_r;

  // Bank change waiting for an update, and the one tied to the update in flight
  bank_t                 bank_wait_r;
  logic                  bank_wait_valid_r;
  bank_t                 bank_armed_r;
  logic                  bank_armed_valid_r;

  logic                  reinit_r;
  coef_t                 g_prev_r;

  // ---------------------------------------------------------------------------
  // Request handling
  // ---------------------------------------------------------------------------
  logic                  commit_take;
  logic                  apply;
  bank_t                 active_next;

  // A commit while one is pending is refused by the register file, so it is
  // ignored here as well.
  assign commit_take = i_commit && !commit_pending_r;
  assign apply       = i_closed && i_boundary;
  assign active_next = bank_armed_valid_r ? bank_armed_r : active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r             <= '0;
      active_r           <= '0;
      staged_r           <= '0;
      staged_bank_r      <= '0;
      commit_pending_r   <= 1'b0;
      commit_armed_r     <= 1'b0;
      bank_wait_r        <= '0;
      bank_wait_valid_r  <= 1'b0;
      bank_armed_r       <= '0;
      bank_armed_valid_r <= 1'b0;
      reinit_r           <= 1'b0;
      g_prev_r           <= '0;
    end else begin
      reinit_r <= 1'b0;

      if (!i_closed) begin
        // Outstanding requests apply at once while open
        if (commit_pending_r) begin
          bank_r[staged_bank_r] <= staged_r;
        end
        if (commit_take) begin
          bank_r[i_commit_bank] <= i_shadow;
        end
        if (i_bank_change) begin
          active_r <= i_bank;
        end else if (bank_wait_valid_r) begin
          active_r <= bank_wait_r;
        end else if (bank_armed_valid_r) begin
          active_r <= bank_armed_r;
        end
        commit_pending_r   <= 1'b0;
        commit_armed_r     <= 1'b0;
        bank_wait_valid_r  <= 1'b0;
        bank_armed_valid_r <= 1'b0;
      end else begin
        // Boundary of the update that holds the armed requests
        if (apply) begin
          // g of the update that ends here, for the shift to the new bank
          g_prev_r <= o_coef.g;
          if (commit_armed_r) begin
            bank_r[staged_bank_r] <= staged_r;
            commit_pending_r      <= 1'b0;
            commit_armed_r        <= 1'b0;
          end
          active_r <= active_next;
          bank_armed_valid_r <= 1'b0;
          reinit_r <= bank_armed_valid_r || (commit_armed_r && (staged_bank_r == active_next));
        end

        // An accepted sample takes the requests made before it
        if (i_arm) begin
          commit_armed_r     <= commit_pending_r;
          bank_armed_r       <= bank_wait_r;
          bank_armed_valid_r <= bank_wait_valid_r;
          bank_wait_valid_r  <= 1'b0;
        end

        // New requests
        if (commit_take) begin
          staged_r         <= i_shadow;
          staged_bank_r    <= i_commit_bank;
          commit_pending_r <= 1'b1;
          commit_armed_r   <= 1'b0;
        end
        if (i_bank_change) begin
          bank_wait_r       <= i_bank;
          bank_wait_valid_r <= 1'b1;
        end
      end
    end
  end

  assign o_coef    = bank_r[active_r];
  assign o_g_prev  = g_prev_r;
  assign o_reinit  = reinit_r;
  assign o_pending = commit_pending_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Requests apply only at a boundary while closed
  a_arm_apart :
  assert property (!(i_arm && i_boundary));
  a_reinit_at_boundary :
  assert property (o_reinit |-> $past(apply));
  a_bank_held_closed :
  assert property (i_closed && !apply |=> $stable(active_r) && $stable(bank_r));
  a_armed_is_pending :
  assert property (commit_armed_r |-> commit_pending_r);
  a_open_holds_nothing :
  assert property (!i_closed |=> !commit_pending_r && !bank_wait_valid_r && !bank_armed_valid_r);
`endif

endmodule
