[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_TAGS_UNIT -DGFR_POOL_PROVED --top gfr_tags_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_binds.sv gfr_tags_fv.sv
prep -top gfr_tags_fv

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
gfr_tags_fv.sv
