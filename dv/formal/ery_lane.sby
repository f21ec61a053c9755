[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ery_lane_props ery_pkg.sv ery_ram_sp.sv ery_ram_2p.sv ery_secded_enc.sv ery_secded_dec.sv ery_fifo.sv ery_root_stage.sv ery_node_stage.sv ery_leaf_stage.sv ery_tree.sv ery_overflow_match.sv ery_overflow.sv ery_scrub.sv ery_merge.sv ery_lane.sv ery_lane_props.sv
prep -top ery_lane_props
# the unit's own assertions expect admission's credit and slot rules, which the free slot stream
# here breaks, so only the harness's assertions are kept. The tables are cut, because the
# alignment does not depend on their contents. The slot payloads are inferred as a memory too,
# and stay uncut, because the profile check follows them down the chain.
chformal -assert -remove ery_lane_props/* ery_lane_props/*walk_beside_key* ery_lane_props/*profile_beside_key* %u %d
cutpoint t:$mem_v2 ery_lane_props/u_lane.payload_q %d

[files]
../../rtl/ery_pkg.sv
../../rtl/ery_ram_sp.sv
../../rtl/ery_ram_2p.sv
../../rtl/ery_secded_enc.sv
../../rtl/ery_secded_dec.sv
../../rtl/ery_fifo.sv
../../rtl/ery_root_stage.sv
../../rtl/ery_node_stage.sv
../../rtl/ery_leaf_stage.sv
../../rtl/ery_tree.sv
../../rtl/ery_overflow_match.sv
../../rtl/ery_overflow.sv
../../rtl/ery_scrub.sv
../../rtl/ery_merge.sv
../../rtl/ery_lane.sv
ery_lane_props.sv
