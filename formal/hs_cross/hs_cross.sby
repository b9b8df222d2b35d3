[tasks]
prove: proof
cover: reach
prove_flush: proof flush
cover_flush: reach flush

[options]
multiclock on
proof: mode prove
reach: mode cover
reach: depth 32

[engines]
proof: abc pdr
reach: smtbmc bitwuzla

[script]
~flush: read_slang --top chw_hs_cross_formal chw_reset_sync_jitter.sv chw_sync2_jitter.sv chw_hs_cross.sv chw_hs_cross_formal.sv
flush: read_slang --top chw_hs_cross_formal -G FLUSH=1 chw_reset_sync_jitter.sv chw_sync2_jitter.sv chw_hs_cross.sv chw_hs_cross_formal.sv
cd chw_hs_cross_formal
connect -unset global_clk
connect -unset u_src_reset_sync.late
connect -unset u_dst_reset_sync.late
connect -unset dut.u_src_settle_sync.late
connect -unset dut.u_settle_sync.late
connect -unset dut.u_src_to_dst_sync.late
connect -unset dut.u_dst_to_src_sync.late
flush: connect -unset dut.g_source_live.u_source_live_sync.late
cd ..
prep -top chw_hs_cross_formal
formalff -clk2ff w:*global_clk %co1 t:$dff %i
select -assert-none w:*global_clk %co1 t:$dff %i
select -assert-min 3 t:$ff
select -clear

[files]
rtl/common/chw_hs_cross.sv
formal/hs_cross/chw_reset_sync_jitter.sv
formal/hs_cross/chw_sync2_jitter.sv
formal/hs_cross/chw_hs_cross_formal.sv
