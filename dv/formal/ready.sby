[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_READY --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv

[files]
rtl ../../rtl
gfr_top_fv.sv
