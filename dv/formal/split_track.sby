[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_SPLIT_INDUCT -DGFR_SPLIT_PROVE_FRONT -DGFR_SPLIT_PROVE_TRACK --top gfr_split_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_pool_props.sv gfr_block_props.sv gfr_bank_props.sv gfr_release_props.sv gfr_top_props.sv gfr_tag_props.sv gfr_space_props.sv gfr_split_props.sv gfr_binds.sv gfr_split_fv.sv
prep -top gfr_split_fv
memory_map
opt -fast
# Leave the back end's outputs to the front free in every cycle
cutpoint w:u_splitter.cut_count w:u_splitter.np_ok w:u_splitter.start_valid w:u_splitter.cancel_valid w:u_splitter.head_func w:u_splitter.head_stream w:u_splitter.head_nblocks w:u_splitter.head_flush w:u_splitter.fire_valid w:u_splitter.fire_func w:u_splitter.reissue_busy w:u_splitter.func_queued w:u_splitter.own_issue_valid w:u_splitter.own_issue w:u_splitter.convert_pending w:u_splitter.convert_stream w:u_splitter.ri_drop_valid w:u_splitter.ri_drop_stream w:u_splitter.func_ok w:u_splitter.st_func_q w:u_splitter.st_enable_q w:u_splitter.mrrs_ok_q w:u_splitter.read_fits w:u_splitter.timeout_q w:u_splitter.flush_room w:u_splitter.reads_held
opt_clean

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
gfr_split_fv.sv
gfr_split_front_fv.svh
