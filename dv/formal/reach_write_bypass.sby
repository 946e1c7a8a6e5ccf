[options]
mode bmc
depth 8
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DGFR_WRITER_REACH -DGFR_WRITER_BYPASS --top gfr_writer_fv -F rtl/gfr.f -F rtl/sim_models.f gfr_writer_props.sv gfr_writer_fv.sv
prep -top gfr_writer_fv

[files]
rtl ../../rtl
gfr_writer_props.sv
gfr_writer_fv.sv
