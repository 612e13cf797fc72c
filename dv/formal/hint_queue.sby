# =============================================================================
# hint_queue.sby : hint table order, count and ownership proof
# =============================================================================

# The table keeps its 16 entries. The default task cuts the time base from 48
# to 16 bits in a copy of the package made here, so that the proof closes in
# about two minutes. The full width took 17 minutes.

[tasks]
t16 default
t48

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
t16: !sed 's/\(localparam int TIME_W *= *\)48;/\116;/' mrm_pkg.sv > mrm_pkg_t16.sv
t16: !grep -q 'localparam int TIME_W *= *16;' mrm_pkg_t16.sv
t16: read_slang -D FORMAL -D SYNTHESIS -G LEAD_W=8 --top fv_hint_queue mrm_pkg_t16.sv mrm_hint_queue.sv fv_hint_queue.sv
t48: read_slang -D FORMAL -D SYNTHESIS --top fv_hint_queue mrm_pkg.sv mrm_hint_queue.sv fv_hint_queue.sv
prep -top fv_hint_queue

[files]
../../rtl/mrm_pkg.sv
../../rtl/mrm_hint_queue.sv
fv_hint_queue.sv
