# =============================================================================
# hint_sched.sby : scheduler keeps the hint table protocol
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top fv_hint_sched mrm_pkg.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_hint_queue.sv mrm_hint_sched.sv fv_hint_sched.sv
prep -top fv_hint_sched

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_reg_pkg.sv
../../rtl/mrm_hint_queue.sv
../../rtl/mrm_hint_sched.sv
fv_hint_sched.sv
