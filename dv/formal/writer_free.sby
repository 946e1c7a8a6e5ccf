[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_WRITER_FREE --top gfr_writer_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_writer_props.sv gfr_binds.sv gfr_writer_fv.sv
prep -top gfr_writer_fv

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
gfr_writer_fv.sv
