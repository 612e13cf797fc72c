// =============================================================================
// mrm_dpc_drivers.sv : sensor, telemetry and alert drivers with the plant
// =============================================================================

module mrm_dpc_drivers
  import mrm_dpc_pkg::*;
  import mrm_dpc_dpi_pkg::*;
  import mrm_dpc_tb_pkg::*;
#(
    parameter int NS = NS_MAX,
    parameter int NC = NC_MAX
) (
    input  logic           i_clk,
    input  logic  [NC-1:0] i_issue_en,
    output logic  [NS-1:0] o_sns_valid,
    output code_t [NS-1:0] o_sns_code,
    output logic           o_tlm_valid,
    output volt_t          o_tlm_volt,
    output curr_t          o_tlm_curr,
    output logic           o_alert
);

  // ---------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------
  // Each sensor and the telemetry either follow the plant or hold the values
  // a test sets. The plant steps every cycle whichever is selected, so that
  // its die voltage always sees the real issue enables.
  bit                   sns_from_plant     [NS];
  bit                   tlm_from_plant = 0;
  bit                   plant_on = 0;

  logic        [NS-1:0] sns_valid_set;
  code_t       [NS-1:0] sns_code_set;

  // Periodic telemetry of a test: period 0 sends nothing
  int unsigned          tlm_period = 0;
  int unsigned          tlm_jitter = 0;
  volt_t                tlm_volt_set = '0;
  curr_t                tlm_curr_set = '0;
  int unsigned          tlm_countdown = 0;
  bit                   tlm_pulse = 0;
  int unsigned          tlm_sent = 0;

  initial begin
    for (int s = 0; s < NS; s++) sns_from_plant[s] = 0;
    sns_valid_set = '0;
    sns_code_set  = '0;
    o_sns_valid   = '0;
    o_sns_code    = '0;
    o_tlm_valid   = 1'b0;
    o_tlm_volt    = '0;
    o_tlm_curr    = '0;
    o_alert       = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Plant step and port update at every edge
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    int              plant_valid;
    longint          plant_codes;
    logic   [NS-1:0] valid_next;
    code_t  [NS-1:0] code_next;
    bit              strobe;

    plant_valid = 0;
    plant_codes = 0;
    if (plant_on) begin
      dpc_plant_step(int'(i_issue_en));
      plant_valid = dpc_plant_sns_valid();
      plant_codes = dpc_plant_sns_code();
    end

    for (int s = 0; s < NS; s++) begin
      if (sns_from_plant[s]) begin
        valid_next[s] = plant_valid[s];
        code_next[s]  = plant_valid[s] ? code_t'(plant_codes >> (8 * s)) : o_sns_code[s];
      end else begin
        valid_next[s] = sns_valid_set[s];
        code_next[s]  = sns_code_set[s];
      end
    end
    o_sns_valid <= valid_next;
    o_sns_code  <= code_next;

    strobe = 0;
    if (tlm_from_plant && plant_on) begin
      if (dpc_plant_tlm_valid() != 0) begin
        strobe = 1;
        o_tlm_volt <= volt_t'(dpc_plant_tlm_volt());
        o_tlm_curr <= curr_t'(dpc_plant_tlm_curr());
      end
    end else if (tlm_pulse) begin
      strobe    = 1;
      tlm_pulse = 0;
      o_tlm_volt <= tlm_volt_set;
      o_tlm_curr <= tlm_curr_set;
    end else if (tlm_period > 0) begin
      if (tlm_countdown > 0) tlm_countdown--;
      if (tlm_countdown == 0) begin
        strobe        = 1;
        tlm_countdown = tlm_period + random_below(tlm_jitter + 1, STREAM_AUX);
        o_tlm_volt <= tlm_volt_set;
        o_tlm_curr <= tlm_curr_set;
      end
    end
    o_tlm_valid <= strobe;
  end

  // ---------------------------------------------------------------------------
  // Test controls
  // ---------------------------------------------------------------------------
  function automatic void sensors_plant(input bit on);
    for (int s = 0; s < NS; s++) sns_from_plant[s] = on;
  endfunction

  // Valid sample held every cycle until changed
  function automatic void sensor_set(input int sensor, input int code, input bit valid = 1);
    sns_code_set[sensor]  = code_t'(code);
    sns_valid_set[sensor] = valid;
  endfunction

  function automatic void sensors_set(input int code, input bit valid = 1);
    for (int s = 0; s < NS; s++) sensor_set(s, code, valid);
  endfunction

  // One strobe at the next edge
  function automatic void tlm_once(input int volt, input int curr);
    tlm_volt_set = volt_t'(volt);
    tlm_curr_set = curr_t'(curr);
    tlm_pulse    = 1;
  endfunction

  function automatic void tlm_periodic(input int period, input int volt, input int curr,
                                       input int jitter = 0);
    tlm_period    = period;
    tlm_jitter    = jitter;
    tlm_volt_set  = volt_t'(volt);
    tlm_curr_set  = curr_t'(curr);
    tlm_countdown = period;
  endfunction

  function automatic void tlm_values(input int volt, input int curr);
    tlm_volt_set = volt_t'(volt);
    tlm_curr_set = curr_t'(curr);
  endfunction

  // The alert input is asynchronous and changes between edges
  task automatic alert_set(input bit value);
    @(negedge i_clk);
    o_alert = value;
  endtask

endmodule
