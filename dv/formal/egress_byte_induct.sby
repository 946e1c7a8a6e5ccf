[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_EGRESS_UNIT -DGFR_EGRESS_BYTE -DGFR_EGRESS_BYTE_INDUCT --top gfr_egress_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_egress_props.sv gfr_binds.sv gfr_egress_fv.sv
prep -top gfr_egress_fv
setundef -undriven -anyseq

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
gfr_egress_props.sv
gfr_binds.sv
gfr_egress_fv.sv
