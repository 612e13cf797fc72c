# =============================================================================
# dpc_pattern.sby : issue-enable window at reduced pattern widths
# =============================================================================

# Each task copies the DPC package with a narrower pattern. The level keeps
# one bit more than the pattern, and LEVEL_MAX stays 2^W. Four clusters are
# proved at every width and the 16 of the block at W = 4. The block width
# (W = 8) is left to simulation.

[tasks]
w4 p4 nc4 default
w5 p5 nc4 default
w6 p6 nc4 default
w4_nc16 p4 nc16 default

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
p4: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\14;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\15;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\116;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p5: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\15;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\16;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\132;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p6: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\16;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\17;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\164;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
!test $(grep -cE 'localparam int (PATTERN_W|LEVEL_W|LEVEL_MAX) *= *(4|5|6|16|32|64|7);' mrm_dpc_pkg_small.sv) -eq 3
nc4: read_slang -D FORMAL -D SYNTHESIS -G NC=4 --top fv_dpc_pattern mrm_dpc_pkg_small.sv mrm_dpc_pattern.sv fv_dpc_pattern.sv
nc16: read_slang -D FORMAL -D SYNTHESIS -G NC=16 --top fv_dpc_pattern mrm_dpc_pkg_small.sv mrm_dpc_pattern.sv fv_dpc_pattern.sv
prep -top fv_dpc_pattern

[files]
../../rtl/mrm_dpc_pkg.sv
../../rtl/mrm_dpc_pattern.sv
fv_dpc_pattern.sv
