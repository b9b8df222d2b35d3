[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top chw_learn_cache_formal chw_pkg.sv chw_learn_cache.sv chw_learn_cache_formal.sv
prep -top chw_learn_cache_formal

[files]
rtl/common/chw_pkg.sv
rtl/core/chw_learn_cache.sv
formal/learn_cache/chw_learn_cache_formal.sv
