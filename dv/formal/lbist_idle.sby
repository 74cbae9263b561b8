# Logic BIST controller outputs hold their idle values outside a session
[options]
mode prove
# The reset hold after i_rst_n is timed by a counter the induction must see
# through, so the depth is RST_LEN (16) + 4
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cnm_pkg.sv cnm_lbist_pkg.sv cnm_lfsr.sv cnm_misr.sv cnm_lbist.sv lbist_idle.sv --top cnm_fml_lbist_idle
prep -top cnm_fml_lbist_idle

[files]
../../rtl/cnm_pkg.sv
../../rtl/cnm_lbist_pkg.sv
../../rtl/cnm_lfsr.sv
../../rtl/cnm_misr.sv
../../rtl/cnm_lbist.sv
lbist_idle.sv
