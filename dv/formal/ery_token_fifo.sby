[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ery_token_fifo_props ery_pkg.sv ery_ram_2p.sv ery_token_fifo.sv ery_token_fifo_props.sv
prep -top ery_token_fifo_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_2p.sv
../../rtl/ery_token_fifo.sv
ery_token_fifo_props.sv
