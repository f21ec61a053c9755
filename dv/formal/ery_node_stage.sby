[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -G LEVEL=1 --top ery_node_stage_props ery_pkg.sv ery_ram_sp.sv ery_secded_dec.sv ery_node_stage.sv ery_node_stage_props.sv
prep -top ery_node_stage_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_sp.sv
../../rtl/ery_secded_dec.sv
../../rtl/ery_node_stage.sv
ery_node_stage_props.sv
