# Row m56 against the RTL where the emitter's read data reaches the management engine, with the
# SRAM macros as black boxes in both designs
[gold]
read_slang -f gold.f --top chw_mgmt_emitter_equiv --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_128x64
prep -top chw_mgmt_emitter_equiv
memory_map
opt_clean

[gate]
read_slang -f gate.f --top chw_mgmt_emitter_equiv --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeregfile_128x64
prep -top chw_mgmt_emitter_equiv
memory_map
opt_clean

# The emitter's read data differs after a write, so it and the engine's selection of it stay
# inside one partition with the registers that take it
[match chw_mgmt_emitter_equiv]
gold-nomatch u_emitter.axon_out_mgmt_rdata
gold-nomatch emitter_rdata
gold-nomatch unit_mgmt_rdata
gold-nomatch u_mgmt.unit_mgmt_rdata
gold-nomatch u_mgmt.unit_rdata
gold-nomatch u_mgmt.respond_data
gate-nomatch u_emitter.axon_out_mgmt_rdata
gate-nomatch emitter_rdata
gate-nomatch unit_mgmt_rdata
gate-nomatch u_mgmt.unit_mgmt_rdata
gate-nomatch u_mgmt.unit_rdata
gate-nomatch u_mgmt.respond_data

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
