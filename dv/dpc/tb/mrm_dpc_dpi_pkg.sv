// =============================================================================
// mrm_dpc_dpi_pkg.sv : DPC reference model and plant imports
// =============================================================================

package mrm_dpc_dpi_pkg;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  localparam int DPC_REF_LAG_MAX = 4;

  import "DPI-C" function void dpc_ref_reset(
    input int ns,
    input int nc
  );
  import "DPI-C" function int dpc_ref_write(
    input int addr,
    input int data,
    input int strb,
    input int lag
  );
  import "DPI-C" function int dpc_ref_read(
    input  int addr,
    output int data,
    input  int lag
  );
  import "DPI-C" function void dpc_ref_step(
    input int     rst_n,
    input int     sns_valid,
    input longint sns_code,
    input int     tlm_valid,
    input int     tlm_volt,
    input int     tlm_curr,
    input int     alert
  );

  // Outputs after the last edge
  import "DPI-C" function int dpc_ref_level(input int cluster);
  import "DPI-C" function int dpc_ref_issue_en();
  import "DPI-C" function int dpc_ref_irq();
  import "DPI-C" function int dpc_ref_state();
  import "DPI-C" function int dpc_ref_cause();

  // Cap updates
  import "DPI-C" function int dpc_ref_commits();
  import "DPI-C" function int dpc_ref_committed();
  import "DPI-C" function int dpc_ref_commit_kind();
  import "DPI-C" function longint dpc_ref_get(
    input string name,
    input int    index
  );

  // Values for the cover points, in the order of the C enumeration
  typedef enum int {
    PEEK_REG,
    PEEK_RESET_DONE,
    PEEK_STATE,
    PEEK_CAUSE,
    PEEK_ALERT_SYNC,
    PEEK_TARGET,
    PEEK_DROOP_LEVEL,
    PEEK_CAP_LEVEL,
    PEEK_LEVEL,
    PEEK_HOLD_CNT,
    PEEK_CLUSTER_SEV,
    PEEK_SEV,
    PEEK_SNS_STALE,
    PEEK_SNS_VALID,
    PEEK_SAMPLE_SEV,
    PEEK_TLM_STALE,
    PEEK_SINCE,
    PEEK_HOLD_FULL,
    PEEK_LAUNCHES,
    PEEK_OVERRUNS,
    PEEK_COMMITTED,
    PEEK_COMMIT_KIND,
    PEEK_OP_STALE,
    PEEK_OP_CLASS_MAP,
    PEEK_OP_CEIL,
    PEEK_OP_SAFE_DEMAND,
    PEEK_OP_CTRL,
    PEEK_CAP_DEMAND,
    PEEK_PL1_DEMAND,
    PEEK_PL2_DEMAND,
    PEEK_ICC_DEMAND,
    PEEK_DMAX,
    PEEK_PL1_INTEG,
    PEEK_PL2_INTEG,
    PEEK_ENERGY,
    PEEK_ENERGY_SNAP
  } peek_e;

  import "DPI-C" function longint dpc_ref_peek(
    input int item,
    input int index
  );

  // ---------------------------------------------------------------------------
  // Plant
  // ---------------------------------------------------------------------------
  import "DPI-C" function void dpc_plant_init(
    input int ns,
    input int nc,
    input int seed
  );
  import "DPI-C" function void dpc_plant_set(
    input string name,
    input real   value
  );
  import "DPI-C" function real dpc_plant_get(input string name);
  import "DPI-C" function void dpc_plant_workload(
    input int  cluster,
    input real workload
  );
  import "DPI-C" function void dpc_plant_step(input int issue_en);
  import "DPI-C" function int dpc_plant_sns_valid();
  import "DPI-C" function longint dpc_plant_sns_code();
  import "DPI-C" function int dpc_plant_tlm_valid();
  import "DPI-C" function int dpc_plant_tlm_volt();
  import "DPI-C" function int dpc_plant_tlm_curr();

endpackage
