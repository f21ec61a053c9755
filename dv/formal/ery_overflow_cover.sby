[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang --top ery_overflow_props ery_pkg.sv ery_overflow_match.sv ery_overflow.sv ery_overflow_props.sv
prep -top ery_overflow_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_overflow_match.sv
../../rtl/ery_overflow.sv
ery_overflow_props.sv
