[tasks]
prove: proof
cover: reach
prove_flush: proof flush
cover_flush: reach flush

[options]
multiclock on
proof: mode prove
reach: mode cover
reach: depth 24

[engines]
proof: abc pdr
reach: smtbmc bitwuzla

[script]
~flush: read_slang --top chw_hs_cross_formal chw_reset_sync.sv chw_sync2_late.sv chw_hs_cross.sv chw_hs_cross_formal.sv
flush: read_slang --top chw_hs_cross_formal -G FLUSH=1 chw_reset_sync.sv chw_sync2_late.sv chw_hs_cross.sv chw_hs_cross_formal.sv
cd chw_hs_cross_formal
connect -unset global_clk
connect -unset dut.u_src_to_dst_sync.global_clk
connect -unset dut.u_dst_to_src_sync.global_clk
connect -unset dut.u_src_to_dst_sync.late
connect -unset dut.u_dst_to_src_sync.late
cd ..
prep -top chw_hs_cross_formal
formalff -clk2ff w:*global_clk %co1 t:$dff %i
select -assert-none w:*global_clk %co1 t:$dff %i
select -assert-min 3 t:$ff
select -clear

[files]
rtl/common/chw_reset_sync.sv
rtl/common/chw_hs_cross.sv
formal/async_fifo/chw_sync2_late.sv
formal/hs_cross/chw_hs_cross_formal.sv
