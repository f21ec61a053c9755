[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -G INVARIANTS=0 --top ery_stats_props ery_pkg.sv ery_ram_sp.sv ery_secded_enc.sv ery_secded_dec.sv ery_stats_select.sv ery_stats_rmw.sv ery_stats.sv ery_stats_props.sv
prep -top ery_stats_props

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_sp.sv
../../rtl/ery_secded_enc.sv
../../rtl/ery_secded_dec.sv
../../rtl/ery_stats_select.sv
../../rtl/ery_stats_rmw.sv
../../rtl/ery_stats.sv
ery_stats_props.sv
