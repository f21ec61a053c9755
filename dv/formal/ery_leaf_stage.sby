[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top ery_leaf_stage_props ery_pkg.sv ery_ram_sp.sv ery_secded_dec.sv ery_leaf_stage.sv ery_leaf_stage_props.sv
prep -top ery_leaf_stage_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_sp.sv
../../rtl/ery_secded_dec.sv
../../rtl/ery_leaf_stage.sv
ery_leaf_stage_props.sv
