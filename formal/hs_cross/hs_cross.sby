[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top chw_hs_cross_formal chw_reset_sync.sv chw_sync2_late.sv chw_hs_cross.sv chw_hs_cross_formal.sv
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
