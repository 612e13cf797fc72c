# =============================================================================
# hint_log.sby : one logged outcome per stored hint
# =============================================================================

# The small task copies the package with a table of 4 hints, a log of 4
# events and a 16-bit time base, so that the reserve fills within a few
# pushes. Leads shrink to 8 bits to fit the time base. The block task keeps
# the package as it is.

[tasks]
small default
block default

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
small: !sed -e 's/\(localparam int TIME_W *= *\)48;/\116;/' -e 's/\(localparam int WAKE_LAT_W *= *\)20;/\17;/' -e 's/\(localparam int HINT_DEPTH *= *\)16;/\14;/' -e 's/\(localparam int HINT_IDX_W *= *\)4;/\12;/' -e 's/\(localparam int HINT_FAR_BIT *= *\)46;/\114;/' -e 's/\(localparam int EVLOG_DEPTH *= *\)32;/\14;/' -e 's/\(localparam int EVLOG_IDX_W *= *\)5;/\12;/' mrm_pkg.sv > mrm_pkg_small.sv
small: !test $(grep -cE 'localparam int (TIME_W *= *16|WAKE_LAT_W *= *7|HINT_DEPTH *= *4|HINT_IDX_W *= *2|HINT_FAR_BIT *= *14|EVLOG_DEPTH *= *4|EVLOG_IDX_W *= *2);' mrm_pkg_small.sv) -eq 7
small: read_slang -D FORMAL -D SYNTHESIS --top fv_hint_log mrm_pkg_small.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_hint_queue.sv mrm_hint_sched.sv fv_hint_log.sv
block: read_slang -D FORMAL -D SYNTHESIS --top fv_hint_log mrm_pkg.sv mrm_axil_pkg.sv mrm_reg_pkg.sv mrm_hint_queue.sv mrm_hint_sched.sv fv_hint_log.sv
prep -top fv_hint_log

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_axil_pkg.sv
../../rtl/mrm_reg_pkg.sv
../../rtl/mrm_hint_queue.sv
../../rtl/mrm_hint_sched.sv
fv_hint_log.sv
