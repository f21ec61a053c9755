[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top ery_root_stage_props ery_pkg.sv ery_secded_dec.sv ery_root_stage.sv ery_root_stage_props.sv
prep -top ery_root_stage_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_secded_dec.sv
../../rtl/ery_root_stage.sv
ery_root_stage_props.sv
