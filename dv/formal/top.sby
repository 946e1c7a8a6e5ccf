[options]
mode bmc
depth 40
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_SPLIT_UNBOUND -DGFR_WRITER_TOP --top gfr_top_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_writer_props.sv gfr_binds.sv gfr_top_fv.sv
prep -top gfr_top_fv

[files]
rtl ../../rtl
gfr_pool_props.sv
gfr_block_props.sv
gfr_bank_props.sv
gfr_release_props.sv
gfr_top_props.sv
gfr_tag_props.sv
gfr_space_props.sv
gfr_split_props.sv
gfr_writer_props.sv
gfr_binds.sv
gfr_top_fv.sv
