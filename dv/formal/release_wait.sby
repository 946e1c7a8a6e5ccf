[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_RELEASE_UNIT -DGFR_RELEASE_WAIT --top gfr_release_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_binds.sv gfr_release_fv.sv
prep -top gfr_release_fv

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
gfr_binds.sv
gfr_release_fv.sv
