[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
# -l turns off the anytime schedule of pdr, which gives up at growing time limits and starts again
prove: abc pdr -l
cover: smtbmc bitwuzla

[script]
# SYNTHESIS keeps the RTL's concurrent assertions out, because read_slang drops them without a word
read_slang -D SYNTHESIS -D FORMAL --top fv_collar_remap cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_collar_remap.sv
prep -top fv_collar_remap

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_spare_rows.sv
../../../rtl/cmb_steer.sv
../../../rtl/cmb_check.sv
../../../rtl/cmb_tt_word.sv
../../../rtl/cmb_collar_core.sv
../../../rtl/cmb_collar_2p.sv
fv_collar_remap.sv
