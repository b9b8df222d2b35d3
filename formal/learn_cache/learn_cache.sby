[tasks]
prove
prove_present

[options]
mode prove
prove_present: depth 2

[engines]
prove: abc pdr
prove_present: smtbmc yices

[script]
prove: read_slang --top chw_learn_cache_formal chw_pkg.sv chw_learn_cache.sv chw_learn_cache_formal.sv
prove_present: read_slang --top chw_learn_cache_formal -D PRESENT_ONLY chw_pkg.sv chw_learn_cache.sv chw_learn_cache_formal.sv
prep -top chw_learn_cache_formal

[files]
rtl/common/chw_pkg.sv
rtl/core/chw_learn_cache.sv
formal/learn_cache/chw_learn_cache_formal.sv
