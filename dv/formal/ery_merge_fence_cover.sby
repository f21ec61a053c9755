[options]
mode cover
depth 52

[engines]
smtbmc yices

[script]
read_slang -G FENCE_CHECK=1 --top ery_merge_props ery_pkg.sv ery_fifo.sv ery_merge.sv ery_merge_props.sv
prep -top ery_merge_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_fifo.sv
../../rtl/ery_merge.sv
ery_merge_props.sv
