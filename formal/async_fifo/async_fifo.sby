[tasks]
prove_start proof induction
prove_running proof induction
prove_any proof search
prove_restart proof search
cover cover_any
cover_running cover
bmc_any

[options]
multiclock on
proof: mode prove
induction: depth 4
cover: mode cover
cover: depth 96
bmc_any: mode bmc
bmc_any: depth 64

[engines]
induction: smtbmc yices
search: abc pdr
cover: smtbmc yices
bmc_any: smtbmc yices

[script]
prove_start: read_slang --top chw_async_fifo_formal -D RESETS_AT_START chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
prove_running: read_slang --top chw_async_fifo_formal -D RESETS_WHILE_RUNNING chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
prove_any: read_slang --top chw_async_fifo_formal -D RESETS_ANY_TIME chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
prove_restart: read_slang --top chw_async_fifo_formal -D RESTART_ONLY chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
cover_any: read_slang --top chw_async_fifo_formal chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
bmc_any: read_slang --top chw_async_fifo_formal chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
cover_running: read_slang --top chw_async_fifo_formal -D RESETS_WHILE_RUNNING chw_reset_sync.sv chw_sync2_late.sv chw_async_fifo.sv chw_async_fifo_formal_tag.sv chw_async_fifo_formal.sv
cd chw_async_fifo_formal
connect -unset global_clk
connect -unset dut.u_wr_to_rd_sync.global_clk
connect -unset dut.u_rd_to_wr_sync.global_clk
connect -unset dut.u_wr_to_rd_sync.late
connect -unset dut.u_rd_to_wr_sync.late
cd ..
prep -top chw_async_fifo_formal
formalff -clk2ff w:*global_clk %co1 t:$dff %i
select -assert-none w:*global_clk %co1 t:$dff %i
select -assert-min 3 t:$ff
select -clear

[files]
rtl/common/chw_reset_sync.sv
rtl/common/chw_async_fifo.sv
formal/async_fifo/chw_sync2_late.sv
formal/async_fifo/chw_async_fifo_formal.sv
formal/async_fifo/chw_async_fifo_formal_tag.sv
