[options]
mode bmc
depth 53

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_BYTE --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv

[files]
rtl ../../rtl
gfr_top_fv.sv
