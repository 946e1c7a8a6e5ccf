[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_REACH_REISSUE --top gfr_split_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_split_fv.sv
prep -top gfr_split_fv

[files]
rtl ../../rtl
gfr_split_fv.sv
