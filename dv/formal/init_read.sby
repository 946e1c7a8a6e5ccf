[options]
mode bmc
depth 50
vcd_sim on

[engines]
btor btormc

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_ENABLE_START -DGFR_READ_START -DGFR_BYTE --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_top_fv.sv
prep -top gfr_top_fv
flatten
memory_map
opt_clean
async2sync
expose -dff
copy gfr_top_fv gfr_init_gold
chformal -remove gfr_init_gold
sim -clock clk -n 49 -w -q gfr_init_gold
cd gfr_init_gold
rename clk clk_frozen
cd ..
delete -port gfr_init_gold/clk_frozen
add -input clk 1 gfr_init_gold
setundef -zero -undriven gfr_init_gold
opt -keepdc -full gfr_init_gold
select -count gfr_init_gold/t:$*dff*
delete gfr_init_gold/t:$*dff*
setundef -undef -undriven gfr_init_gold
setattr -unset init gfr_init_gold/w:*
miter -equiv -ignore_gold_x -flatten gfr_init_gold gfr_top_fv gfr_init_miter
read_verilog -formal -DGFR_INIT_READ -DGFR_INIT_STEPS=49 gfr_init_fv.sv
hierarchy -top gfr_init_fv
prep -top gfr_init_fv

[files]
rtl ../../rtl
gfr_top_fv.sv
gfr_init_fv.sv
