[options]
mode bmc
depth 12
vcd_sim on

[engines]
btor btormc

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_INIT_CREDITS --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv

[files]
rtl ../../rtl
gfr_top_fv.sv
