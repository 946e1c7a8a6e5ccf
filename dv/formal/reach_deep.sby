[options]
mode bmc
depth 56
vcd_sim on

[engines]
abc bmc3 -S 47

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_REACH_OUTPUT --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv

[files]
rtl ../../rtl
gfr_top_fv.sv
