[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
prove: mode prove
prove: depth 2

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc yices

[script]
read_slang --top chw_router_formal -D FORMAL chw_pkg.sv chw_ram_1r1w.sv chw_rr_arbiter.sv chw_router_vc_fifo.sv chw_router_input.sv chw_router_alloc.sv chw_router.sv chw_router_props.sv chw_router_fifo_props.sv chw_router_formal.sv
prep -top chw_router_formal
memory_map
opt -full

[files]
rtl/common/chw_pkg.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_rr_arbiter.sv
rtl/mesh/chw_router_vc_fifo.sv
rtl/mesh/chw_router_input.sv
rtl/mesh/chw_router_alloc.sv
rtl/mesh/chw_router.sv
formal/router/chw_router_props.sv
formal/router/chw_router_fifo_props.sv
formal/router/chw_router_formal.sv
