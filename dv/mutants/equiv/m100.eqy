# Row m100 against the RTL at the router's output VC. The router inputs are cut out of both
# designs, so their registered heads and eligibility flags are free inputs and the proof holds for
# any of their values. The other outputs are dropped.
[gold]
read_slang -f gold.f --top chw_router --blackboxed-module fakeregfile_128x64 --blackboxed-module chw_router_input
prep -flatten -top chw_router
delete -port o:* o:out_vc %d
expose -input w:head_valid w:head_eligible w:head_flit w:head_request w:head_drop w:head_error
expose -input w:pop_valid w:pop_error w:occupancy w:port_read_ready w:port_read_valid w:port_read_data
delete t:chw_router_input
opt_clean -purge

[gate]
read_slang -f gate.f --top chw_router --blackboxed-module fakeregfile_128x64 --blackboxed-module chw_router_input
prep -flatten -top chw_router
delete -port o:* o:out_vc %d
expose -input w:head_valid w:head_eligible w:head_flit w:head_request w:head_drop w:head_error
expose -input w:pop_valid w:pop_error w:occupancy w:port_read_ready w:port_read_valid w:port_read_data
delete t:chw_router_input
opt_clean -purge

# The output VC register takes an OR over the grants, which are one-hot only because the arbiters
# make them so, so the allocator and the credit counts it reads stay in the partition of out_vc.
[match chw_router]
gold-nomatch router_alloc.*
gold-nomatch alloc_*
gold-nomatch credit_*
gate-nomatch router_alloc.*
gate-nomatch alloc_*
gate-nomatch credit_*

[strategy pdr]
use sby
depth 4
engine abc pdr
