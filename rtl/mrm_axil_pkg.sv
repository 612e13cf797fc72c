// =============================================================================
// mrm_axil_pkg.sv : AXI4-Lite widths and responses
// =============================================================================

package mrm_axil_pkg;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Byte strobes
  // ---------------------------------------------------------------------------
  function automatic data_t strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic data_t merge(data_t old_word, data_t new_word, data_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

endpackage
