# =============================================================================
# div_srt4.sby : divider proofs at three small sizes
# =============================================================================

[tasks]
w6
w8_q5
w7_d3

[options]
mode prove
w6: depth 12
w8_q5: depth 11
w7_d3: depth 11

[engines]
smtbmc yices

[script]
w6: read_slang -D FORMAL -D SYNTHESIS -G DVD_W=6 -G DVS_W=6 -G Q_W=6 --top fv_div_srt4 mrm_div_srt4.sv fv_div_srt4.sv
w8_q5: read_slang -D FORMAL -D SYNTHESIS -G DVD_W=8 -G DVS_W=4 -G Q_W=5 --top fv_div_srt4 mrm_div_srt4.sv fv_div_srt4.sv
w7_d3: read_slang -D FORMAL -D SYNTHESIS -G DVD_W=7 -G DVS_W=3 -G Q_W=4 --top fv_div_srt4 mrm_div_srt4.sv fv_div_srt4.sv
prep -top fv_div_srt4

[files]
../../rtl/mrm_div_srt4.sv
fv_div_srt4.sv
