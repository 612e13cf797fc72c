// =============================================================================
// fv_div_srt4.sv : divider latency and result properties
// =============================================================================

module fv_div_srt4 #(
    parameter int DVD_W = 6,
    parameter int DVS_W = 6,
    parameter int Q_W   = 6
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_start,
    input logic [DVD_W-1:0] i_dividend,
    input logic [DVS_W-1:0] i_divisor
);

  // Start to done, ceil((Q_W + 2) / 2) + 4
  localparam int LATENCY = (Q_W + 3) / 2 + 4;
  localparam int AGE_W = $clog2(LATENCY + 1);
  localparam int WIDE_W = DVD_W + DVS_W + 2;

  logic             busy;
  logic             done;
  logic [  Q_W-1:0] quot;
  logic [DVS_W-1:0] rem;
  logic [  Q_W-1:0] quot_rnd;
  logic             div_zero;
  logic             overflow;

  mrm_div_srt4 #(
      .DVD_W(DVD_W),
      .DVS_W(DVS_W),
      .Q_W  (Q_W)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_start),
      .i_dividend(i_dividend),
      .i_divisor (i_divisor),
      .o_busy    (busy),
      .o_done    (done),
      .o_quot    (quot),
      .o_rem     (rem),
      .o_quot_rnd(quot_rnd),
      .o_div_zero(div_zero),
      .o_overflow(overflow)
  );

  // ---------------------------------------------------------------------------
  // Reference results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [Q_W-1:0]   quot;
    logic [DVS_W-1:0] rem;
    logic [Q_W-1:0]   quot_rnd;
    logic             div_zero;
    logic             overflow;
  } result_t;

  function automatic result_t expect_div(input logic [DVD_W-1:0] a, input logic [DVS_W-1:0] d);
    logic    [WIDE_W-1:0] q;
    logic    [WIDE_W-1:0] r;
    logic    [WIDE_W-1:0] q_rnd;
    result_t              res;

    q = '0;
    r = '0;
    if (d != '0) begin
      q = WIDE_W'(a) / WIDE_W'(d);
      r = WIDE_W'(a) - q * WIDE_W'(d);
    end
    q_rnd = q + WIDE_W'((r << 1) >= WIDE_W'(d));

    res.div_zero = (d == '0);
    res.overflow = !res.div_zero && (q_rnd >= (WIDE_W'(1) << Q_W));
    if (res.div_zero || res.overflow) begin
      res.quot     = '1;
      res.rem      = '0;
      res.quot_rnd = '1;
    end else begin
      res.quot     = Q_W'(q);
      res.rem      = DVS_W'(r);
      res.quot_rnd = Q_W'(q_rnd);
    end
    return res;
  endfunction

  result_t seen;
  logic    accept;

  assign seen = '{
          quot: quot,
          rem: rem,
          quot_rnd: quot_rnd,
          div_zero: div_zero,
          overflow: overflow
      };
  assign accept = i_rst_n && i_start && !busy;

  // ---------------------------------------------------------------------------
  // Operation in flight
  // ---------------------------------------------------------------------------
  // Age 1 is the cycle after the start and LATENCY the done cycle
  logic [AGE_W-1:0] age_r;
  logic [DVD_W-1:0] dividend_r;
  logic [DVS_W-1:0] divisor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (accept) begin
      age_r <= AGE_W'(1);
    end else if (age_r == '0 || age_r == AGE_W'(LATENCY)) begin
      age_r <= '0;
    end else begin
      age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      dividend_r <= i_dividend;
      divisor_r  <= i_divisor;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic    done_due;
  logic    busy_due;
  result_t expect_now;

  assign done_due   = (age_r == AGE_W'(LATENCY));
  assign busy_due   = (age_r != '0) && !done_due;
  assign expect_now = expect_div(dividend_r, divisor_r);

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

  a_done_latency :
  assert property (@(posedge i_clk) init_r || done == done_due);
  a_busy_window :
  assert property (@(posedge i_clk) init_r || busy == busy_due);
  a_result :
  assert property (@(posedge i_clk) init_r || !done_due || seen == expect_now);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  int unsigned fails[3];
  int unsigned hits [3];

  a_done_latency :
  assert property (accept |=> !done [* LATENCY - 1] ##1 done)
  else fails[0]++;
  a_done_cause :
  assert property (done |-> $past(accept, LATENCY))
  else fails[0]++;
  a_busy_window :
  assert property (accept |=> busy [* LATENCY - 1] ##1 !busy)
  else fails[1]++;
  a_busy_cause :
  assert property ($rose(busy) |-> $past(accept))
  else fails[1]++;
  a_result :
  assert property (accept |-> ##LATENCY seen == expect_div(
      $past(i_dividend, LATENCY), $past(i_divisor, LATENCY)
  ))
  else fails[2]++;

  // Attempts of each property, for the summary of the run
  always @(posedge i_clk) begin
    hits[0] += 32'(accept);
    hits[1] += 32'(accept);
    hits[2] += 32'(i_rst_n && done);
  end
`endif

endmodule
