[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang --top ery_token_fifo_props ery_pkg.sv ery_ram_2p.sv ery_token_fifo.sv ery_token_fifo_props.sv
prep -top ery_token_fifo_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_2p.sv
../../rtl/ery_token_fifo.sv
ery_token_fifo_props.sv
