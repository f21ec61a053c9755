[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top ery_cmd_cpl_props ery_pkg.sv ery_cmd_cpl.sv ery_cmd_cpl_props.sv
prep -top ery_cmd_cpl_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_cmd_cpl.sv
ery_cmd_cpl_props.sv
