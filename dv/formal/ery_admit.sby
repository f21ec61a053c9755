[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top ery_admit_props ery_pkg.sv ery_admit.sv ery_admit_props.sv
prep -top ery_admit_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_admit.sv
ery_admit_props.sv
