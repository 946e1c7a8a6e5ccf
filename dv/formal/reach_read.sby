[options]
mode bmc
depth 21
vcd_sim on

[engines]
btor btormc

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_ENABLE_START -DGFR_READ_START -DGFR_REACH_OUTPUT --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv
flatten
chformal -lower
async2sync
sim -clock clk -n 49 -w -q

[files]
rtl ../../rtl
gfr_top_fv.sv
