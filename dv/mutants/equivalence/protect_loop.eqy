# =============================================================================
# protect_loop.eqy : protection against a copy with one mutant
# =============================================================================

[gold]
read_slang -D SYNTHESIS --top mrm_protect gold/rtl/mrm_pkg.sv gold/rtl/mrm_reg_pkg.sv gold/rtl/mrm_protect.sv
prep -top mrm_protect

[gate]
read_slang -D SYNTHESIS --top mrm_protect gate/rtl/mrm_pkg.sv gate/rtl/mrm_reg_pkg.sv gate/rtl/mrm_protect.sv
prep -top mrm_protect

# Every register and named net is matched by name
[strategy sat]
use sat
depth 5
