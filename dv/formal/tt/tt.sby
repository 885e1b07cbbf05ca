[tasks]
safety: word
bound_clean: word
bound_aborts: word
cover: word
cover_clean: word
sweep: tester
sweep_cover: tester

[options]
safety: mode prove
safety: depth 12
bound_clean: mode prove
bound_clean: depth 20
bound_aborts: mode prove
bound_aborts: depth 60
cover: mode cover
cover: depth 60
cover_clean: mode cover
cover_clean: depth 24
sweep: mode prove
sweep: depth 12
sweep_cover: mode cover
sweep_cover: depth 16

[engines]
safety: smtbmc yices
bound_clean: smtbmc yices
bound_aborts: smtbmc yices
cover: smtbmc bitwuzla
cover_clean: smtbmc bitwuzla
sweep: smtbmc yices
sweep_cover: smtbmc yices

[script]
# SYNTHESIS keeps the RTL's concurrent assertions out, because read_slang drops them without a word
safety: read_slang -D SYNTHESIS -D FORMAL --top fv_tt -G BOUND_MODE=0 cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_tt.sv
bound_clean: read_slang -D SYNTHESIS -D FORMAL --top fv_tt -G BOUND_MODE=2 cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_tt.sv
bound_aborts: read_slang -D SYNTHESIS -D FORMAL --top fv_tt -G BOUND_MODE=1 cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_tt.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top fv_tt -G BOUND_MODE=1 cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_tt.sv
cover_clean: read_slang -D SYNTHESIS -D FORMAL --top fv_tt -G BOUND_MODE=2 cmb_pkg.sv cmb_spare_rows.sv cmb_steer.sv cmb_check.sv cmb_tt_word.sv cmb_collar_core.sv cmb_collar_2p.sv fv_tt.sv
sweep: read_slang -D SYNTHESIS -D FORMAL --top fv_sweep cmb_pkg.sv cmb_transparent.sv fv_sweep.sv
sweep_cover: read_slang -D SYNTHESIS -D FORMAL --top fv_sweep cmb_pkg.sv cmb_transparent.sv fv_sweep.sv
word: prep -top fv_tt
tester: prep -top fv_sweep

[files]
../../../rtl/cmb_pkg.sv
../../../rtl/cmb_spare_rows.sv
../../../rtl/cmb_steer.sv
../../../rtl/cmb_check.sv
../../../rtl/cmb_tt_word.sv
../../../rtl/cmb_collar_core.sv
../../../rtl/cmb_collar_2p.sv
fv_tt.sv
../../../rtl/cmb_transparent.sv
fv_sweep.sv
