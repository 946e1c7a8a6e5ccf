[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_SPLIT_INDUCT -DGFR_SPLIT_PROVE_ORDER -DGFR_SPLIT_CUT_ORDER -DGFR_SPLIT_PROVE_QUEUED --top gfr_split_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_binds.sv gfr_split_order_fv.sv gfr_split_fv.sv
prep -top gfr_split_fv
memory_map
opt -fast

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
gfr_split_order_fv.sv
gfr_split_fv.sv
gfr_split_front_fv.svh
