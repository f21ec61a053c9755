[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top ery_merge_map_props ery_pkg.sv ery_fifo.sv ery_merge.sv ery_merge_map_props.sv
prep -top ery_merge_map_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_fifo.sv
../../rtl/ery_merge.sv
ery_merge_map_props.sv
