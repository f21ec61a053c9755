[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang --top ery_axi_wr_arb_props ery_pkg.sv ery_axi_wr_arb.sv ery_axi_wr_arb_props.sv
prep -top ery_axi_wr_arb_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_axi_wr_arb.sv
ery_axi_wr_arb_props.sv
