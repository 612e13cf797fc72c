# =============================================================================
# dpc_pattern.sby : issue-enable window at reduced pattern widths
# =============================================================================

# Each task copies the DPC package with a narrower pattern. The level keeps
# one bit more than the pattern, and LEVEL_MAX stays 2^W. Four clusters are
# proved at every width and the 16 of the block at W = 4. The task at W = 7
# runs only with FORMAL_ALL=1 for its length. The block width (W = 8) is
# left to simulation. The loops of the wrapper need more than the default
# unroll limit of the reader from W = 7.

[tasks]
w4 p4 nc4 default
w5 p5 nc4 default
w6 p6 nc4 default
w4_nc16 p4 nc16 default
w7 p7 nc4

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
p4: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\14;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\15;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\116;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p4: !test $(grep -cE 'localparam int (PATTERN_W *= *4|LEVEL_W *= *5|LEVEL_MAX *= *16);' mrm_dpc_pkg_small.sv) -eq 3
p5: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\15;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\16;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\132;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p5: !test $(grep -cE 'localparam int (PATTERN_W *= *5|LEVEL_W *= *6|LEVEL_MAX *= *32);' mrm_dpc_pkg_small.sv) -eq 3
p6: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\16;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\17;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\164;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p6: !test $(grep -cE 'localparam int (PATTERN_W *= *6|LEVEL_W *= *7|LEVEL_MAX *= *64);' mrm_dpc_pkg_small.sv) -eq 3
p7: !sed -e 's/\(localparam int PATTERN_W *= *\)8;/\17;/' -e 's/\(localparam int LEVEL_W *= *\)9;/\18;/' -e 's/\(localparam int LEVEL_MAX *= *\)256;/\1128;/' mrm_dpc_pkg.sv > mrm_dpc_pkg_small.sv
p7: !test $(grep -cE 'localparam int (PATTERN_W *= *7|LEVEL_W *= *8|LEVEL_MAX *= *128);' mrm_dpc_pkg_small.sv) -eq 3
nc4: read_slang --unroll-limit=100000 -D FORMAL -D SYNTHESIS -G NC=4 --top fv_dpc_pattern mrm_dpc_pkg_small.sv mrm_dpc_pattern.sv fv_dpc_pattern.sv
nc16: read_slang --unroll-limit=100000 -D FORMAL -D SYNTHESIS -G NC=16 --top fv_dpc_pattern mrm_dpc_pkg_small.sv mrm_dpc_pattern.sv fv_dpc_pattern.sv
prep -top fv_dpc_pattern

[files]
../../rtl/mrm_dpc_pkg.sv
../../rtl/mrm_dpc_pattern.sv
fv_dpc_pattern.sv
