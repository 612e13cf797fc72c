// =============================================================================
// mrm_div_srt4.sv : radix-4 SRT divider with carry-save remainder
// =============================================================================

module mrm_div_srt4 #(
    parameter int DVD_W = 40,
    parameter int DVS_W = 16,
    parameter int Q_W   = 24
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [DVD_W-1:0] i_dividend,
    input  logic [DVS_W-1:0] i_divisor,
    output logic             o_busy,
    output logic             o_done,
    output logic [Q_W-1:0]   o_quot,
    output logic [DVS_W-1:0] o_rem,
    output logic [Q_W-1:0]   o_quot_rnd,
    output logic             o_div_zero,
    output logic             o_overflow
);

endmodule
